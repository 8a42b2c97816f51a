// Grant of the next TLP: expired completions first, then round robin.
module cm_txa_arb (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [3:0] ready,      // head TLP whole, covered and in order
    input  wire [3:0] expired,    // port holds an expired completion
    input  wire       open,       // the TX stream can take a new TLP
    output wire       grant,
    output reg  [1:0] grant_port
);

  localparam PORTS = 4;

  // Ports 0 and 1 (rxd and hrt) share completion credits.
  localparam [PORTS-1:0] CPL_PORTS = 4'b0011;

  // ELIGIBLE SET, REGISTERED
  // A grant changes its port's head and its type's consumed count one cycle
  // later, so the set seen in the next cycle is stale for both. A winner that
  // shares either with the last grant waits a cycle instead of being skipped,
  // which keeps the rotation fair. Only 1-beat TLPs see the bubble.
  reg [PORTS-1:0] ready_q;
  reg             last_valid_q;
  reg [      1:0] last_port_q;
  reg [      1:0] rr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {PORTS{1'b0}};
    end else begin
      ready_q <= ready;
    end
  end

  // PICK
  wire    [PORTS-1:0] urgent = ready_q & expired;
  wire    [PORTS-1:0] pool = (urgent != {PORTS{1'b0}}) ? urgent : ready_q;
  reg                 found;
  reg     [      1:0] index;
  integer             step;

  always @(*) begin
    found      = 1'b0;
    grant_port = rr_q;
    for (step = 1; step <= PORTS; step = step + 1) begin
      index = rr_q + step[1:0];
      if (!found && pool[index]) begin
        found      = 1'b1;
        grant_port = index;
      end
    end
  end

  wire same_port = (grant_port == last_port_q);
  wire same_type = CPL_PORTS[grant_port] && CPL_PORTS[last_port_q];
  wire stale = last_valid_q && (same_port || same_type);

  assign grant = open && found && !stale;

  // ROTATION
  // Expired grants leave the pointer alone, so a burst of them does not give
  // the ports just served another turn ahead of the ones still waiting.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_port_q  <= 2'd0;
      rr_q         <= 2'd0;
    end else begin
      last_valid_q <= grant;
      if (grant) begin
        last_port_q <= grant_port;
      end
      if (grant && urgent == {PORTS{1'b0}}) begin
        rr_q <= grant_port;
      end
    end
  end

endmodule
