// Source midstates and the choice of the oldest eligible head block.
`include "cm_widths.vh"

module cm_cnd_pick (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [          `CM_NSRC-1:0] blk_valid,
    input  wire [          `CM_NSRC-1:0] blk_last,
    input  wire [`CM_NSRC*`CM_SEQ_W-1:0] blk_seq,
    input  wire [          `CM_NSRC-1:0] b0_busy,    // a block 0 of that source is in a context
    input  wire                          take,       // the picked block is copied this cycle
    input  wire                          mid_write,
    input  wire [         `CM_SRC_W-1:0] mid_src,
    input  wire [      `CM_DIGEST_W-1:0] mid_in,
    output wire                          pick_ok,    // picked block is still eligible
    output wire [         `CM_SRC_W-1:0] pick_src,
    output wire [      `CM_DIGEST_W-1:0] mid_out     // midstate of pick_src
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SOURCES = CM_NSRC;
  localparam STAMP = CM_SEQ_W;

  reg  [    CM_NSRC-1:0] mid_valid_q;
  reg  [CM_DIGEST_W-1:0] mid_q        [0:SOURCES-1];
  reg                    pick_valid_q;
  reg  [   CM_SRC_W-1:0] pick_src_q;

  // ELIGIBILITY
  wire [    SOURCES-1:0] eligible;
  wire [    SOURCES-1:0] taken;
  wire [    SOURCES-1:0] candidate;

  assign eligible  = blk_valid & ((blk_last & mid_valid_q) | (~blk_last & ~mid_valid_q & ~b0_busy));
  assign taken     = take ? (4'b0001 << pick_src_q) : 4'b0000;
  assign candidate = eligible & ~taken;

  // OLDEST STAMP
  // Stamps wrap at 256, so the older of two is the one whose difference is negative.
  wire [STAMP-1:0] stamp      [0:SOURCES-1];
  wire [STAMP-1:0] diff01;
  wire [STAMP-1:0] diff23;
  wire             take1_of01;
  wire             take3_of23;
  wire [      1:0] pair_lo;
  wire [      1:0] pair_hi;
  wire             pair_lo_ok;
  wire             pair_hi_ok;
  wire [STAMP-1:0] diff_final;
  wire [      1:0] oldest;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_stamp
      assign stamp[s] = blk_seq[STAMP*s+:STAMP];
    end
  endgenerate

  assign diff01     = stamp[1] - stamp[0];
  assign diff23     = stamp[3] - stamp[2];
  assign take1_of01 = candidate[1] && (!candidate[0] || diff01[STAMP-1]);
  assign take3_of23 = candidate[3] && (!candidate[2] || diff23[STAMP-1]);
  assign pair_lo    = take1_of01 ? 2'd1 : 2'd0;
  assign pair_hi    = take3_of23 ? 2'd3 : 2'd2;
  assign pair_lo_ok = candidate[0] || candidate[1];
  assign pair_hi_ok = candidate[2] || candidate[3];
  assign diff_final = stamp[pair_hi] - stamp[pair_lo];
  assign oldest     = (pair_hi_ok && (!pair_lo_ok || diff_final[STAMP-1])) ? pair_hi : pair_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_src_q   <= 2'd0;
    end else begin
      pick_valid_q <= |candidate;
      pick_src_q   <= oldest;
    end
  end

  // MIDSTATES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 4'b0000;
    end else begin
      mid_valid_q <= (mid_valid_q & ~(taken & blk_last)) | (mid_write ? (4'b0001 << mid_src) : 4'b0000);
    end
  end

  always @(posedge clk) begin
    if (mid_write) begin
      mid_q[mid_src] <= mid_in;
    end
  end

  assign pick_ok  = pick_valid_q && eligible[pick_src_q];
  assign pick_src = pick_src_q;
  assign mid_out  = mid_q[pick_src_q];

endmodule
