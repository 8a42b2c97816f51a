`include "cm_formal_ref.svh"

module prove_arb_fair (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] ready,
    input wire [4:0] expired,
    input wire       open,
    input wire       open_urgent,
    input wire [2:0] open_port
);

  localparam PORTS = 5;
  localparam EXP = 2;

  wire       grant;
  wire [2:0] grant_port;

  cm_txa_arb dut (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .expired(expired),
      .open(open),
      .open_urgent(open_urgent),
      .open_port(open_port),
      .grant(grant),
      .grant_port(grant_port)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // READY AS THE ARBITER SEES IT
  reg [PORTS-1:0] ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= {PORTS{1'b0}};
    end else begin
      ready_q <= ready;
    end
  end

  wire [PORTS-1:0] urgent = ready_q & expired;
  wire any_urgent = (urgent != {PORTS{1'b0}}) || ready_q[EXP];

  // PROPERTIES
  // A port that stays ready sees at most one ordinary grant to each of the
  // three other ordinary ports before its own. Grants made while an expired
  // completion is ready do not move the rotation and are not counted.
  wire [PORTS*4-1:0] passed;

  cm_ref_arb_passed #(
      .PORTS(PORTS),
      .EXP  (EXP)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .ready_q(ready_q),
      .any_urgent(any_urgent),
      .grant(grant),
      .grant_port(grant_port),
      .passed(passed)
  );

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      if (g != EXP) begin : g_ordinary
        always @(posedge clk) begin
          if (rst_n) begin
            arb_fair : assert (passed[g*4+:4] <= PORTS - 2);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n && grant) begin
      arb_ready : assert (ready_q[grant_port]);
      if (ready_q[EXP]) begin
        arb_lane_first : assert (grant_port == EXP);
      end else if (urgent != {PORTS{1'b0}}) begin
        arb_urgent_first : assert (urgent[grant_port]);
      end
    end
  end

endmodule
