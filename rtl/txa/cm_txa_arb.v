// Grant of the next TLP: expired completions first, then round robin.
`include "cm_widths.vh"

module cm_txa_arb (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [ `CM_TXA_PORTS-1:0] ready,        // head TLP whole, covered and in order
    input  wire [ `CM_TXA_PORTS-1:0] expired,      // port holds an expired completion
    input  wire                      open,         // the TX stream can take a new TLP
    input  wire                      open_urgent,  // the granted TLP has not started
    input  wire [`CM_TXA_PORT_W-1:0] open_port,    // port of that TLP
    output wire                      grant,
    output reg  [`CM_TXA_PORT_W-1:0] grant_port
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include file holds more fields than one module uses.
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = CM_TXA_PORTS;
  localparam EXP = 2;  // expired lane of the held-read tracker

  // Ports 0 to 2 (rxd, hrt, hrt_exp) share completion credits.
  localparam [PORTS-1:0] CPL_PORTS = 5'b00111;

  // ELIGIBLE SET, REGISTERED
  // A grant changes its port's head and its type's consumed count one cycle
  // later, so the set seen in the next cycle is stale for both. A winner that
  // shares either with the last grant waits a cycle instead of being skipped,
  // which keeps the rotation fair. Only 1-beat TLPs see the bubble.
  reg [        PORTS-1:0] ready_q;
  reg                     last_valid_q;
  reg [CM_TXA_PORT_W-1:0] last_port_q;
  reg [CM_TXA_PORT_W-1:0] rr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {PORTS{1'b0}};
    end else begin
      ready_q <= ready;
    end
  end

  // PICK
  // The expired lane wins outright; expired completions still queued on the
  // other completion port come next.
  wire [PORTS-1:0] lane = {{(PORTS - EXP - 1) {1'b0}}, ready_q[EXP], {EXP{1'b0}}};
  wire [PORTS-1:0] urgent = ready_q & expired;
  wire    [PORTS-1:0] pool = (lane != {PORTS{1'b0}}) ? lane :
                             (urgent != {PORTS{1'b0}}) ? urgent : ready_q;
  wire any_urgent = (urgent != {PORTS{1'b0}}) || ready_q[EXP];
  reg found;
  reg [3:0] sum;
  reg [CM_TXA_PORT_W-1:0] index;
  integer step;

  always @(*) begin
    found      = 1'b0;
    grant_port = rr_q;
    for (step = 1; step <= PORTS; step = step + 1) begin
      sum   = {1'b0, rr_q} + step[3:0];
      index = (sum >= PORTS) ? sum[2:0] - PORTS[2:0] : sum[2:0];
      if (!found && pool[index]) begin
        found      = 1'b1;
        grant_port = index;
      end
    end
  end

  wire same_port = (grant_port == last_port_q);
  wire same_type = CPL_PORTS[grant_port] && CPL_PORTS[last_port_q];
  wire stale = last_valid_q && (same_port || same_type);

  // A TLP behind the granted one in its own port cannot pass it.
  assign grant = found && !stale &&
      (open || (open_urgent && any_urgent && grant_port != open_port));

  // ROTATION
  // Expired grants leave the pointer alone, so a burst of them does not give
  // the ports just served another turn ahead of the ones still waiting.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_port_q  <= {CM_TXA_PORT_W{1'b0}};
      rr_q         <= {CM_TXA_PORT_W{1'b0}};
    end else begin
      last_valid_q <= grant;
      if (grant) begin
        last_port_q <= grant_port;
      end
      if (grant && !any_urgent) begin
        rr_q <= grant_port;
      end
    end
  end

endmodule
