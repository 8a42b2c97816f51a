// SHA-256 conditioner: two interleaved hash contexts from raw windows to digests.
`include "cm_widths.vh"

module cm_cnd (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    output wire                  cnd_rb_hit,
    output wire [          31:0] cnd_rb_rdata,

    // SOURCE FRONT END
    input  wire [            `CM_NSRC-1:0] sfe_cnd_blk_valid,
    input  wire [            `CM_NSRC-1:0] sfe_cnd_blk_last,
    input  wire [ `CM_NSRC*`CM_SLOT_W-1:0] sfe_cnd_blk_slot,
    input  wire [  `CM_NSRC*`CM_SEQ_W-1:0] sfe_cnd_blk_seq,
    input  wire [`CM_NSRC*`CM_BLOCK_W-1:0] sfe_cnd_blk_data,
    output wire [            `CM_NSRC-1:0] cnd_sfe_blk_take,
    input  wire [  `CM_NSRC*`CM_NSLOT-1:0] sfe_cnd_quar,
    output wire                            cnd_sfe_rel_valid,
    output wire [           `CM_SRC_W-1:0] cnd_sfe_rel_src,
    output wire [          `CM_SLOT_W-1:0] cnd_sfe_rel_slot,

    // POOL MANAGER
    output wire                    cnd_pool_valid,
    input  wire                    pool_cnd_ready,
    output wire [`CM_DIGEST_W-1:0] cnd_pool_digest,
    output wire [   `CM_SRC_W-1:0] cnd_pool_src,

    // STATUS
    output wire cnd_kat_ok,
    output wire cnd_ctl_kat_fail
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_sha256.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLK = CM_BLOCK_W;
  localparam WORD = 32;
  localparam CONTEXTS = 2;

  localparam WIN_SFE = 2'd0;
  localparam WIN_KAT0 = 2'd1;
  localparam WIN_KAT1 = 2'd2;

  localparam KS_DRAIN = 3'd0;
  localparam KS_START = 3'd1;
  localparam KS_WAIT = 3'd2;
  localparam KS_CHECK = 3'd3;
  localparam KS_READY = 3'd4;

  // PHASE
  // The context numbered cnd_phase_q is in round stage 2, the other one in stage 1.
  reg cnd_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnd_phase_q <= 1'b0;
    end else begin
      cnd_phase_q <= ~cnd_phase_q;
    end
  end

  wire                   stage1_ctx = ~cnd_phase_q;
  wire                   stage2_ctx = cnd_phase_q;

  // CONTEXT SIGNALS
  wire [CM_DIGEST_W-1:0] fin_out;
  wire [CM_DIGEST_W-1:0] mid_out;
  wire                   pick_ok;
  wire [   CM_SRC_W-1:0] pick_src;
  wire                   take;
  wire                   kat_start;
  wire                   kat_clear;
  wire                   accept;
  reg                    out_valid_q;
  reg                    out_ctx_q;

  wire                   ctx_free                  [0:CONTEXTS-1];
  wire                   ctx_idle                  [0:CONTEXTS-1];
  wire                   ctx_done                  [0:CONTEXTS-1];
  wire                   ctx_kat_done              [0:CONTEXTS-1];
  wire                   ctx_prep_load             [0:CONTEXTS-1];
  wire [           31:0] ctx_init_h                [0:CONTEXTS-1];
  wire [            5:0] ctx_k_index               [0:CONTEXTS-1];
  wire [    CM_NSRC-1:0] ctx_b0_busy               [0:CONTEXTS-1];
  wire                   ctx_load_hc               [0:CONTEXTS-1];
  wire                   ctx_win_load              [0:CONTEXTS-1];
  wire [            1:0] ctx_win_sel               [0:CONTEXTS-1];
  wire                   ctx_win_hold              [0:CONTEXTS-1];
  wire                   ctx_mid_write             [0:CONTEXTS-1];
  wire                   ctx_drop                  [0:CONTEXTS-1];
  wire [   CM_SRC_W-1:0] ctx_src                   [0:CONTEXTS-1];
  wire [  CM_SLOT_W-1:0] ctx_slot                  [0:CONTEXTS-1];
  wire [CM_DIGEST_W-1:0] ctx_hc                    [0:CONTEXTS-1];

  genvar c;
  generate
    for (c = 0; c < CONTEXTS; c = c + 1) begin : g_ctx
      cm_cnd_ctx u_ctx (
          .clk      (clk),
          .rst_n    (rst_n),
          .at_s2    (stage2_ctx == c),
          .take     (take && stage2_ctx == c),
          .take_last(sfe_cnd_blk_last[pick_src]),
          .take_src (pick_src),
          .take_slot(sfe_cnd_blk_slot[CM_SLOT_W*pick_src+:CM_SLOT_W]),
          .mid_data (mid_out),
          .kat_start(kat_start),
          .kat_clear(kat_clear),
          .fin_out  (fin_out),
          .quar     (sfe_cnd_quar),
          .accept   (accept && out_ctx_q == c),
          .free     (ctx_free[c]),
          .idle     (ctx_idle[c]),
          .done     (ctx_done[c]),
          .kat_done (ctx_kat_done[c]),
          .prep_load(ctx_prep_load[c]),
          .init_h   (ctx_init_h[c]),
          .k_index  (ctx_k_index[c]),
          .b0_busy  (ctx_b0_busy[c]),
          .load_hc  (ctx_load_hc[c]),
          .win_load (ctx_win_load[c]),
          .win_sel  (ctx_win_sel[c]),
          .win_hold (ctx_win_hold[c]),
          .mid_write(ctx_mid_write[c]),
          .drop     (ctx_drop[c]),
          .src      (ctx_src[c]),
          .slot     (ctx_slot[c]),
          .hc       (ctx_hc[c])
      );
    end
  endgenerate

  // BLOCK PICK AND MIDSTATES
  reg  [2:0] kat_state_q;
  reg        kat_pass_q;
  reg        kat_fail_q;
  wire       enabled;

  assign enabled = (kat_state_q == KS_READY) && kat_pass_q;
  assign take    = enabled && ctx_free[stage2_ctx] && pick_ok;

  cm_cnd_pick u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .blk_valid(sfe_cnd_blk_valid),
      .blk_last (sfe_cnd_blk_last),
      .blk_seq  (sfe_cnd_blk_seq),
      .b0_busy  (ctx_b0_busy[0] | ctx_b0_busy[1]),
      .take     (take),
      .mid_write(ctx_mid_write[0] || ctx_mid_write[1]),
      .mid_src  (ctx_src[stage2_ctx]),
      .mid_in   (fin_out),
      .pick_ok  (pick_ok),
      .pick_src (pick_src),
      .mid_out  (mid_out)
  );

  assign cnd_sfe_blk_take = take ? (4'b0001 << pick_src) : 4'b0000;

  // ROUND DATAPATH
  wire [1:0] win_sel;
  reg [BLK-1:0] win_blk;
  wire [31:0] word0;
  wire [31:0] word1;
  wire [CM_DIGEST_W-1:0] state;

  assign win_sel = ctx_win_sel[stage2_ctx];

  always @(*) begin
    case (win_sel)
      WIN_SFE:  win_blk = sfe_cnd_blk_data[BLK*pick_src+:BLK];
      WIN_KAT0: win_blk = CM_SHA256_KAT_MSG[2*BLK-1:BLK];
      WIN_KAT1: win_blk = CM_SHA256_KAT_MSG[BLK-1:0];
      default:  win_blk = CM_SHA256_PAD_BLK;
    endcase
  end

  cm_cnd_sched u_sched (
      .clk     (clk),
      .load    (ctx_win_load[stage2_ctx]),
      .load_blk(win_blk),
      .hold    (ctx_win_hold[stage2_ctx]),
      .word0_q (word0),
      .word1_q (word1)
  );

  cm_cnd_round u_round (
      .clk      (clk),
      .load_hc  (ctx_load_hc[stage2_ctx]),
      .hc_s2    (ctx_hc[stage2_ctx]),
      .prep_load(ctx_prep_load[stage2_ctx]),
      .init_h   (ctx_init_h[stage2_ctx]),
      .k_index  (ctx_k_index[stage2_ctx]),
      .word0_q  (word0),
      .word1_q  (word1),
      .state_q  (state)
  );

  cm_cnd_fin u_fin (
      .clk    (clk),
      .state_q(state),
      .hc_s1  (ctx_hc[stage1_ctx]),
      .hc_s2  (ctx_hc[stage2_ctx]),
      .fin_out(fin_out)
  );

  // KNOWN-ANSWER TEST
  wire       kat_run;
  reg  [1:0] kat_match_q;
  reg        kat_fail_pulse_q;

  assign kat_start = (kat_state_q == KS_START);
  assign kat_clear = (kat_state_q == KS_CHECK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kat_match_q <= 2'b00;
    end else begin
      kat_match_q <= {ctx_hc[1] == CM_SHA256_KAT_DIGEST, ctx_hc[0] == CM_SHA256_KAT_DIGEST};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kat_state_q      <= KS_DRAIN;
      kat_pass_q       <= 1'b0;
      kat_fail_q       <= 1'b0;
      kat_fail_pulse_q <= 1'b0;
    end else begin
      kat_fail_pulse_q <= 1'b0;
      case (kat_state_q)
        KS_DRAIN: begin
          if (ctx_idle[0] && ctx_idle[1] && !out_valid_q) begin
            kat_state_q <= KS_START;
            kat_pass_q  <= 1'b0;
            kat_fail_q  <= 1'b0;
          end
        end
        KS_START: begin
          if (!ctx_idle[0] && !ctx_idle[1]) begin
            kat_state_q <= KS_WAIT;
          end
        end
        KS_WAIT: begin
          if (ctx_kat_done[0] && ctx_kat_done[1]) begin
            kat_state_q <= KS_CHECK;
          end
        end
        KS_CHECK: begin
          kat_state_q      <= KS_READY;
          kat_pass_q       <= &kat_match_q;
          kat_fail_q       <= ~&kat_match_q;
          kat_fail_pulse_q <= ~&kat_match_q;
        end
        default: begin
          if (kat_run) begin
            kat_state_q <= KS_DRAIN;
          end
        end
      endcase
    end
  end

  // The header flag stays high through a rerun's drain, because the drained
  // windows still deliver. CND_STATUS bit 3 falls at the CND_CTRL write.
  assign cnd_kat_ok       = kat_pass_q;
  assign cnd_ctl_kat_fail = kat_fail_pulse_q;

  // DIGEST OUTPUT
  // The offered context holds its digest until the pool takes it.
  assign accept           = out_valid_q && pool_cnd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_ctx_q   <= 1'b0;
    end else if (!out_valid_q || pool_cnd_ready) begin
      if (ctx_done[0] && !(accept && !out_ctx_q)) begin
        out_valid_q <= 1'b1;
        out_ctx_q   <= 1'b0;
      end else if (ctx_done[1] && !(accept && out_ctx_q)) begin
        out_valid_q <= 1'b1;
        out_ctx_q   <= 1'b1;
      end else begin
        out_valid_q <= 1'b0;
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_swap
      wire [WORD-1:0] word = ctx_hc[out_ctx_q][255-WORD*i-:WORD];
      assign cnd_pool_digest[WORD*i+:WORD] = {word[7:0], word[15:8], word[23:16], word[31:24]};
    end
  endgenerate

  assign cnd_pool_valid = out_valid_q;
  assign cnd_pool_src   = ctx_src[out_ctx_q];

  // SLOT RELEASE
  reg  [ CONTEXTS-1:0] rel_pend_q;
  reg  [ CM_SRC_W-1:0] rel_src_q      [0:CONTEXTS-1];
  reg  [CM_SLOT_W-1:0] rel_slot_q     [0:CONTEXTS-1];
  reg                  rel_valid_q;
  reg  [ CM_SRC_W-1:0] rel_out_src_q;
  reg  [CM_SLOT_W-1:0] rel_out_slot_q;
  wire [ CONTEXTS-1:0] rel_event;

  assign rel_event[0] = (accept && !out_ctx_q) || ctx_drop[0];
  assign rel_event[1] = (accept && out_ctx_q) || ctx_drop[1];

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_pend_q     <= {CONTEXTS{1'b0}};
      rel_valid_q    <= 1'b0;
      rel_out_src_q  <= 2'd0;
      rel_out_slot_q <= 2'd0;
      for (k = 0; k < CONTEXTS; k = k + 1) begin
        rel_src_q[k]  <= 2'd0;
        rel_slot_q[k] <= 2'd0;
      end
    end else begin
      rel_valid_q <= |rel_pend_q;
      if (rel_pend_q[0]) begin
        rel_out_src_q  <= rel_src_q[0];
        rel_out_slot_q <= rel_slot_q[0];
        rel_pend_q[0]  <= 1'b0;
      end else if (rel_pend_q[1]) begin
        rel_out_src_q  <= rel_src_q[1];
        rel_out_slot_q <= rel_slot_q[1];
        rel_pend_q[1]  <= 1'b0;
      end
      for (k = 0; k < CONTEXTS; k = k + 1) begin
        if (rel_event[k]) begin
          rel_pend_q[k] <= 1'b1;
          rel_src_q[k]  <= ctx_src[k];
          rel_slot_q[k] <= ctx_slot[k];
        end
      end
    end
  end

  assign cnd_sfe_rel_valid = rel_valid_q;
  assign cnd_sfe_rel_src   = rel_out_src_q;
  assign cnd_sfe_rel_slot  = rel_out_slot_q;

  // REGISTERS
  cm_cnd_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_func     (rb_func),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_be       (rb_be),
      .cnd_rb_hit  (cnd_rb_hit),
      .cnd_rb_rdata(cnd_rb_rdata),
      .kat_busy    (kat_state_q != KS_READY),
      .kat_pass    (kat_pass_q),
      .kat_fail    (kat_fail_q),
      .enabled     (enabled),
      .digest_inc  (accept),
      .qdrop_inc   (ctx_drop[0] || ctx_drop[1]),
      .kat_run     (kat_run)
  );

endmodule
