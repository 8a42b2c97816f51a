// SHA-256 message schedule window, split over the two round stages.
`include "cm_widths.vh"

module cm_cnd_sched (
    input  wire                   clk,
    input  wire                   load,      // stage-2 context starts a new block
    input  wire [`CM_BLOCK_W-1:0] load_blk,  // W[0] in the top word
    input  wire                   hold,      // stage-2 context ends its preparation pass
    output wire [           31:0] word0_q,
    output wire [           31:0] word1_q
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam HALF = 16;
  localparam BLK = CM_BLOCK_W;

  // WINDOW (STAGE-1 INPUT), W[t] in the top word
  reg  [ BLK-1:0] win_q;

  wire [WORD-1:0] w0;
  wire [WORD-1:0] w1;
  wire [WORD-1:0] w9;
  wire [WORD-1:0] w14;

  assign w0  = win_q[BLK-1-:WORD];
  assign w1  = win_q[BLK-1-WORD-:WORD];
  assign w9  = win_q[BLK-1-9*WORD-:WORD];
  assign w14 = win_q[BLK-1-14*WORD-:WORD];

  // STAGE 1
  wire [WORD-1:0] small_sigma0;
  wire [WORD-1:0] small_sigma1;

  assign small_sigma0 = {w1[6:0], w1[31:7]} ^ {w1[17:0], w1[31:18]} ^ {3'b000, w1[31:3]};
  assign small_sigma1 = {w14[16:0], w14[31:17]} ^ {w14[18:0], w14[31:19]} ^ {10'b0, w14[31:10]};

  // W[t+16] = small_sigma1 + W[t+9] + small_sigma0 + W[t]
  wire [WORD-1:0] part_sum;
  wire [WORD-1:0] part_carry;
  wire [WORD-1:0] new_sum;
  wire [WORD-1:0] new_carry;
  wire [  HALF:0] new_low;

  cm_cnd_csa u_csa0 (
      .in_x (small_sigma1),
      .in_y (w9),
      .in_z (small_sigma0),
      .sum  (part_sum),
      .carry(part_carry)
  );

  cm_cnd_csa u_csa1 (
      .in_x (part_sum),
      .in_y (part_carry),
      .in_z (w0),
      .sum  (new_sum),
      .carry(new_carry)
  );

  assign new_low = {1'b0, new_sum[HALF-1:0]} + {1'b0, new_carry[HALF-1:0]};

  // STAGE-1 REGISTERS
  reg [ BLK-1:0] win_s1;
  reg [HALF-1:0] new_hi_sum_s1;
  reg [HALF-1:0] new_hi_carry_s1;
  reg [  HALF:0] new_low_s1;

  always @(posedge clk) begin
    win_s1          <= win_q;
    new_hi_sum_s1   <= new_sum[WORD-1:HALF];
    new_hi_carry_s1 <= new_carry[WORD-1:HALF];
    new_low_s1      <= new_low;
  end

  // STAGE 2
  wire [HALF-1:0] new_high;

  assign new_high = new_hi_sum_s1 + new_hi_carry_s1 + {{(HALF - 1) {1'b0}}, new_low_s1[HALF]};

  always @(posedge clk) begin
    if (load) begin
      win_q <= load_blk;
    end else if (hold) begin
      win_q <= win_s1;
    end else begin
      win_q <= {win_s1[BLK-WORD-1:0], new_high, new_low_s1[HALF-1:0]};
    end
  end

  assign word0_q = w0;
  assign word1_q = w1;

endmodule
