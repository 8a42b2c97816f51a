// Feed-forward addition that closes a compression, split like the round.
`include "cm_widths.vh"

module cm_cnd_fin (
    input  wire                    clk,
    input  wire [`CM_DIGEST_W-1:0] state_q,  // working variables of the stage-1 context
    // Stage 1 adds the low halves of each word and stage 2 the high halves.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CM_DIGEST_W-1:0] hc_s1,    // chaining value of the stage-1 context
    input  wire [`CM_DIGEST_W-1:0] hc_s2,    // chaining value of the stage-2 context
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`CM_DIGEST_W-1:0] fin_out   // valid in the stage-2 cycle that follows
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam HALF = 16;
  localparam WORDS = 8;

  genvar i;
  generate
    for (i = 0; i < WORDS; i = i + 1) begin : g_word
      wire [  HALF:0] low;
      reg  [  HALF:0] low_s1;  // carry out in the top bit
      reg  [HALF-1:0] high_s1;

      assign low = {1'b0, state_q[WORD*i+:HALF]} + {1'b0, hc_s1[WORD*i+:HALF]};

      always @(posedge clk) begin
        low_s1  <= low;
        high_s1 <= state_q[WORD*i+HALF+:HALF];
      end

      assign fin_out[WORD*i+:WORD] = {
        high_s1 + hc_s2[WORD*i+HALF+:HALF] + {{(HALF - 1) {1'b0}}, low_s1[HALF]}, low_s1[HALF-1:0]
      };
    end
  endgenerate

endmodule
