// Source front end: four noise sources packed into windows for the conditioner.
`include "cm_widths.vh"

module cm_sfe (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [             `CM_NSRC-1:0] src_bit,
    input  wire [             `CM_NSRC-1:0] src_valid,
    input  wire                             rb_valid,
    input  wire                             rb_write,
    input  wire [           `CM_FUNC_W-1:0] rb_func,
    input  wire [                     15:0] rb_addr,
    input  wire [                     31:0] rb_wdata,
    input  wire [                      3:0] rb_be,
    output wire                             sfe_rb_hit,
    output wire [                     31:0] sfe_rb_rdata,
    output wire [             `CM_NSRC-1:0] sfe_cnd_blk_valid,
    output wire [             `CM_NSRC-1:0] sfe_cnd_blk_last,
    output wire [  `CM_NSRC*`CM_SLOT_W-1:0] sfe_cnd_blk_slot,
    output wire [   `CM_NSRC*`CM_SEQ_W-1:0] sfe_cnd_blk_seq,
    output wire [ `CM_NSRC*`CM_BLOCK_W-1:0] sfe_cnd_blk_data,
    input  wire [             `CM_NSRC-1:0] cnd_sfe_blk_take,
    output wire [   `CM_NSRC*`CM_NSLOT-1:0] sfe_cnd_quar,
    input  wire                             cnd_sfe_rel_valid,
    input  wire [            `CM_SRC_W-1:0] cnd_sfe_rel_src,
    input  wire [           `CM_SLOT_W-1:0] cnd_sfe_rel_slot,
    output wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,
    output wire                             sfe_health_event
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [CM_NSRC-1:0] recover;
  wire [CM_NSRC-1:0] fill;
  wire [CM_NSRC-1:0] state_change;
  wire [CM_NSRC*CM_NSTATS*CM_WORD_W-1:0] stats;

  // FILL STAMP
  // Blocks that turn full in the same cycle share a stamp.
  reg [CM_SEQ_W-1:0] seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_q <= {CM_SEQ_W{1'b0}};
    else if (|fill) seq_q <= seq_q + 1'b1;
  end

  // SOURCES
  genvar source;
  generate
    for (source = 0; source < CM_NSRC; source = source + 1) begin : g_src
      cm_sfe_src u_src (
          .clk          (clk),
          .rst_n        (rst_n),
          .src_bit      (src_bit[source]),
          .src_valid    (src_valid[source]),
          .recover      (recover[source]),
          .blk_take     (cnd_sfe_blk_take[source]),
          .rel_valid    (cnd_sfe_rel_valid && (cnd_sfe_rel_src == source)),
          .rel_slot     (cnd_sfe_rel_slot),
          .seq          (seq_q),
          .blk_valid    (sfe_cnd_blk_valid[source]),
          .blk_last     (sfe_cnd_blk_last[source]),
          .blk_slot     (sfe_cnd_blk_slot[CM_SLOT_W*source+:CM_SLOT_W]),
          .blk_seq      (sfe_cnd_blk_seq[CM_SEQ_W*source+:CM_SEQ_W]),
          .blk_data     (sfe_cnd_blk_data[CM_BLOCK_W*source+:CM_BLOCK_W]),
          .quar         (sfe_cnd_quar[CM_NSLOT*source+:CM_NSLOT]),
          .fill         (fill[source]),
          .state        (sfe_src_state[CM_SRC_ST_W*source+:CM_SRC_ST_W]),
          .state_change (state_change[source]),
          .count_samples(stats[(CM_NSTATS*source+CM_STAT_SAMPLES)*CM_WORD_W+:CM_WORD_W]),
          .count_fails  (stats[(CM_NSTATS*source+CM_STAT_FAILS)*CM_WORD_W+:CM_WORD_W]),
          .count_drops  (stats[(CM_NSTATS*source+CM_STAT_DROPS)*CM_WORD_W+:CM_WORD_W]),
          .count_quars  (stats[(CM_NSTATS*source+CM_STAT_QUARS)*CM_WORD_W+:CM_WORD_W])
      );
    end
  endgenerate

  // REGISTERS
  cm_sfe_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_func     (rb_func),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_be       (rb_be),
      .src_state   (sfe_src_state),
      .state_change(state_change),
      .stats       (stats),
      .sfe_rb_hit  (sfe_rb_hit),
      .sfe_rb_rdata(sfe_rb_rdata),
      .recover     (recover)
  );

  assign sfe_health_event = |state_change;

endmodule
