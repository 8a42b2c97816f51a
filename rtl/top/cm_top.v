// Chamomile-EP top level: one SR-IOV entropy endpoint behind a 128-bit transaction layer.
`include "cm_widths.vh"

module cm_top (
    input  wire                       clk,
    input  wire                       rst_n,
    // RX
    input  wire                       rx_valid,
    output wire                       rx_ready,
    input  wire                       rx_sop,
    input  wire                       rx_eop,
    input  wire [     `CM_BEAT_W-1:0] rx_data,
    input  wire [     `CM_FUNC_W-1:0] rx_func,
    output wire                       rx_np_ok,
    // TX
    output wire                       tx_valid,
    input  wire                       tx_ready,
    output wire                       tx_sop,
    output wire                       tx_eop,
    output wire [     `CM_BEAT_W-1:0] tx_data,
    // Credit limits
    input  wire [ `CM_CRED_HDR_W-1:0] cred_ph_limit,
    input  wire [`CM_CRED_DATA_W-1:0] cred_pd_limit,
    input  wire [ `CM_CRED_HDR_W-1:0] cred_nph_limit,
    input  wire [`CM_CRED_DATA_W-1:0] cred_npd_limit,
    input  wire [ `CM_CRED_HDR_W-1:0] cred_cplh_limit,
    input  wire [`CM_CRED_DATA_W-1:0] cred_cpld_limit,
    input  wire                       cred_ph_inf,
    input  wire                       cred_pd_inf,
    input  wire                       cred_nph_inf,
    input  wire                       cred_npd_inf,
    input  wire                       cred_cplh_inf,
    input  wire                       cred_cpld_inf,
    // Sideband
    input  wire [      `CM_NFUNC-1:0] flr_req,
    output wire [      `CM_NFUNC-1:0] flr_done,
    input  wire [      `CM_NFUNC-1:0] bus_master_en,
    input  wire [      `CM_NFUNC-1:0] msix_en,
    input  wire [      `CM_NFUNC-1:0] msix_fmask,
    input  wire [      `CM_NFUNC-1:0] ats_en,
    input  wire                       vf_enable,
    input  wire [     `CM_FUNC_W-1:0] num_vfs,
    input  wire [      `CM_RID_W-1:0] pf_rid,
    input  wire [               15:0] first_vf_offset,
    input  wire [               15:0] vf_stride,
    // Error reports
    output wire                       err_valid,
    input  wire                       err_ready,
    output wire [     `CM_FUNC_W-1:0] err_func,
    output wire [ `CM_ERR_TYPE_W-1:0] err_type,
    output wire                       err_hdr_valid,
    output wire                       err_overflow,
    output wire [     `CM_BEAT_W-1:0] err_hdr,
    // Noise sources
    input  wire [       `CM_NSRC-1:0] src_bit,
    input  wire [       `CM_NSRC-1:0] src_valid,
    // Seed port
    input  wire                       seed_req_valid,
    output wire                       seed_req_ready,
    input  wire [     `CM_FUNC_W-1:0] seed_req_instance,
    input  wire                       seed_req_gen,
    output wire                       seed_rsp_valid,
    input  wire                       seed_rsp_ready,
    output wire [     `CM_FUNC_W-1:0] seed_rsp_instance,
    output wire                       seed_rsp_gen,
    output wire [     `CM_BEAT_W-1:0] seed_rsp_data,
    output wire                       seed_rsp_last,
    output wire [  `CM_SEED_ST_W-1:0] seed_rsp_status
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  wire                           rst_sync_n;

  // REGISTER BUS
  wire                           rb_valid;
  wire                           rb_write;
  wire [          CM_FUNC_W-1:0] rb_func;
  wire [                   15:0] rb_addr;
  wire [                   31:0] rb_wdata;
  wire [                    3:0] rb_be;
  wire                           ctl_rb_hit;
  wire [                   31:0] ctl_rb_rdata;
  wire                           sfe_rb_hit;
  wire [                   31:0] sfe_rb_rdata;
  wire                           cnd_rb_hit;
  wire [                   31:0] cnd_rb_rdata;
  wire                           pool_rb_hit;
  wire [                   31:0] pool_rb_rdata;
  wire                           hrt_rb_hit;
  wire [                   31:0] hrt_rb_rdata;
  wire                           dma_rb_hit;
  wire [                   31:0] dma_rb_rdata;
  wire                           msix_rb_hit;
  wire [                   31:0] msix_rb_rdata;
  wire                           atc_rb_hit;
  wire [                   31:0] atc_rb_rdata;

  // FUNCTION CONTROL
  wire [  CM_NFUNC*CM_RID_W-1:0] ctl_rid;
  wire [           CM_NFUNC-1:0] ctl_func_ok;
  wire                           ctl_ready;
  wire [           CM_NFUNC-1:0] ctl_flr_busy;
  wire [           CM_NFUNC-1:0] hrt_flr_done;
  wire [           CM_NFUNC-1:0] pool_flr_done;
  wire [           CM_NFUNC-1:0] dma_flr_done;
  wire [           CM_NFUNC-1:0] msix_flr_done;
  wire [           CM_NFUNC-1:0] txa_ctl_pending;
  wire                           rxd_ctl_err_valid;
  wire [          CM_FUNC_W-1:0] rxd_ctl_err_func;
  wire [      CM_ERR_TYPE_W-1:0] rxd_ctl_err_type;
  wire [          CM_BEAT_W-1:0] rxd_ctl_err_hdr;
  wire                           pool_ctl_ded_valid;
  wire [          CM_FUNC_W-1:0] pool_ctl_ded_func;
  wire                           cnd_ctl_kat_fail;
  wire                           atc_ctl_err_valid;
  wire [          CM_FUNC_W-1:0] atc_ctl_err_func;
  wire [          CM_BEAT_W-1:0] atc_ctl_err_hdr;
  wire                           ctl_msix_err;

  // ENTROPY PATH
  wire [            CM_NSRC-1:0] sfe_cnd_blk_valid;
  wire [            CM_NSRC-1:0] sfe_cnd_blk_last;
  wire [  CM_NSRC*CM_SLOT_W-1:0] sfe_cnd_blk_slot;
  wire [   CM_NSRC*CM_SEQ_W-1:0] sfe_cnd_blk_seq;
  wire [ CM_NSRC*CM_BLOCK_W-1:0] sfe_cnd_blk_data;
  wire [            CM_NSRC-1:0] cnd_sfe_blk_take;
  wire [   CM_NSRC*CM_NSLOT-1:0] sfe_cnd_quar;
  wire                           cnd_sfe_rel_valid;
  wire [           CM_SRC_W-1:0] cnd_sfe_rel_src;
  wire [          CM_SLOT_W-1:0] cnd_sfe_rel_slot;
  wire [CM_NSRC*CM_SRC_ST_W-1:0] sfe_src_state;
  wire                           sfe_health_event;
  wire                           cnd_pool_valid;
  wire                           pool_cnd_ready;
  wire [        CM_DIGEST_W-1:0] cnd_pool_digest;
  wire [           CM_SRC_W-1:0] cnd_pool_src;
  wire                           cnd_kat_ok;

  // HELD READS
  wire [          CM_TIME_W-1:0] rxd_time;
  wire                           rxd_hrt_valid;
  wire                           hrt_rxd_ready;
  wire [          CM_FUNC_W-1:0] rxd_hrt_func;
  wire [           CM_RID_W-1:0] rxd_hrt_rid;
  wire [           CM_TAG_W-1:0] rxd_hrt_tag;
  wire [            CM_TC_W-1:0] rxd_hrt_tc;
  wire [          CM_ATTR_W-1:0] rxd_hrt_attr;
  wire [        CM_RD_LEN_W-1:0] rxd_hrt_len;
  wire [            CM_LA_W-1:0] rxd_hrt_la;
  wire [            CM_BC_W-1:0] rxd_hrt_bc;
  wire [          CM_TIME_W-1:0] rxd_hrt_arrival;
  wire                           hrt_pool_req_valid;
  wire                           pool_hrt_req_ready;
  wire [          CM_FUNC_W-1:0] hrt_pool_req_func;
  wire [                    3:0] hrt_pool_req_words;
  wire                           pool_hrt_gnt_valid;
  wire [                    3:0] pool_hrt_gnt_words;
  wire                           pool_hrt_gnt_blocked;
  wire                           pool_hrt_word_valid;
  wire [          CM_WORD_W-1:0] pool_hrt_word_data;
  wire                           pool_hrt_word_bad;
  wire [           CM_NFUNC-1:0] pool_hrt_nonempty;
  wire [CM_NFUNC*CM_LEVEL_W-1:0] pool_hrt_level;
  wire [           CM_NFUNC-1:0] hrt_pool_wait;
  wire [           CM_NFUNC-1:0] hrt_pool_claim;
  wire                           hrt_pool_act_valid;
  wire [          CM_FUNC_W-1:0] hrt_pool_act_func;

  // RINGS
  wire                           dma_pool_req_valid;
  wire                           pool_dma_req_ready;
  wire [          CM_FUNC_W-1:0] dma_pool_req_func;
  wire                           pool_dma_gnt_valid;
  wire                           pool_dma_gnt_ok;
  wire                           pool_dma_word_valid;
  wire [          CM_WORD_W-1:0] pool_dma_word_data;
  wire                           pool_dma_word_bad;
  wire [           CM_NFUNC-1:0] pool_dma_avail;
  wire [           CM_NFUNC-1:0] dma_pool_ring_on;
  wire                           dma_msix_valid;
  wire [          CM_FUNC_W-1:0] dma_msix_func;
  wire                           dma_msix_vec;

  // TRANSLATION
  // Both the ring engine and the cache see ATS enable through this one
  // register, so a fall reaches them in the same cycle.
  reg  [           CM_NFUNC-1:0] ats_en_q;
  wire                           rxd_atc_valid;
  wire                           atc_rxd_ready;
  wire                           rxd_atc_sop;
  wire                           rxd_atc_eop;
  wire [          CM_BEAT_W-1:0] rxd_atc_data;
  wire [          CM_FUNC_W-1:0] rxd_atc_func;
  wire                           dma_atc_lk_valid;
  wire                           atc_dma_lk_ready;
  wire [                    1:0] dma_atc_lk_kind;
  wire [          CM_FUNC_W-1:0] dma_atc_lk_func;
  wire [          CM_PAGE_W-1:0] dma_atc_lk_page;
  wire                           atc_dma_an_valid;
  wire                           atc_dma_an_hit;
  wire                           atc_dma_an_untr;
  wire [          CM_PAGE_W-1:0] atc_dma_an_addr;
  wire [          CM_WSEQ_W-1:0] atc_dma_an_seq;
  wire [           CM_NFUNC-1:0] atc_dma_fill;
  wire [           CM_NFUNC-1:0] atc_dma_clear;
  wire                           atc_dma_stop_valid;
  wire [          CM_FUNC_W-1:0] atc_dma_stop_func;
  wire [                    2:0] atc_dma_stop_cause;
  wire [          CM_PAGE_W-1:0] atc_dma_stop_page;
  wire [           CM_NFUNC-1:0] dma_atc_ring_on;
  wire [          CM_WSEQ_W-1:0] dma_atc_oldest;

  // TX PRODUCERS
  wire                           rxd_txa_valid;
  wire                           txa_rxd_ready;
  wire                           rxd_txa_sop;
  wire                           rxd_txa_eop;
  wire [          CM_BEAT_W-1:0] rxd_txa_data;
  wire                           hrt_txa_valid;
  wire                           txa_hrt_ready;
  wire                           hrt_txa_sop;
  wire                           hrt_txa_eop;
  wire [          CM_BEAT_W-1:0] hrt_txa_data;
  wire                           hrt_txa_exp_valid;
  wire                           txa_hrt_exp_ready;
  wire                           hrt_txa_exp_sop;
  wire                           hrt_txa_exp_eop;
  wire [          CM_BEAT_W-1:0] hrt_txa_exp_data;
  wire                           dma_txa_valid;
  wire                           txa_dma_ready;
  wire                           dma_txa_sop;
  wire                           dma_txa_eop;
  wire [          CM_BEAT_W-1:0] dma_txa_data;
  wire                           msix_txa_valid;
  wire                           txa_msix_ready;
  wire                           msix_txa_sop;
  wire                           msix_txa_eop;
  wire [          CM_BEAT_W-1:0] msix_txa_data;
  wire                           atc_txa_inv_valid;
  wire                           txa_atc_inv_ready;
  wire                           atc_txa_inv_sop;
  wire                           atc_txa_inv_eop;
  wire [          CM_BEAT_W-1:0] atc_txa_inv_data;
  wire                           atc_txa_req_valid;
  wire                           txa_atc_req_ready;
  wire                           atc_txa_req_sop;
  wire                           atc_txa_req_eop;
  wire [          CM_BEAT_W-1:0] atc_txa_req_data;
  wire                           txa_dma_done;
  wire                           txa_dma_sent;
  wire                           txa_msix_done;
  wire                           txa_msix_sent;
  wire                           txa_atc_req_done;
  wire                           txa_atc_req_sent;
  wire [          CM_FUNC_W-1:0] txa_atc_req_func;
  wire [           CM_TAG_W-1:0] txa_atc_req_tag;

  cm_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst_n_sync(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ats_en_q <= 33'd0;
    end else begin
      ats_en_q <= ats_en;
    end
  end

  cm_rxd u_rxd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_sop(rx_sop),
      .rx_eop(rx_eop),
      .rx_data(rx_data),
      .rx_func(rx_func),
      .rx_np_ok(rx_np_ok),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .ctl_rb_hit(ctl_rb_hit),
      .ctl_rb_rdata(ctl_rb_rdata),
      .sfe_rb_hit(sfe_rb_hit),
      .sfe_rb_rdata(sfe_rb_rdata),
      .cnd_rb_hit(cnd_rb_hit),
      .cnd_rb_rdata(cnd_rb_rdata),
      .pool_rb_hit(pool_rb_hit),
      .pool_rb_rdata(pool_rb_rdata),
      .hrt_rb_hit(hrt_rb_hit),
      .hrt_rb_rdata(hrt_rb_rdata),
      .dma_rb_hit(dma_rb_hit),
      .dma_rb_rdata(dma_rb_rdata),
      .msix_rb_hit(msix_rb_hit),
      .msix_rb_rdata(msix_rb_rdata),
      .atc_rb_hit(atc_rb_hit),
      .atc_rb_rdata(atc_rb_rdata),
      .rxd_time(rxd_time),
      .rxd_hrt_valid(rxd_hrt_valid),
      .hrt_rxd_ready(hrt_rxd_ready),
      .rxd_hrt_func(rxd_hrt_func),
      .rxd_hrt_rid(rxd_hrt_rid),
      .rxd_hrt_tag(rxd_hrt_tag),
      .rxd_hrt_tc(rxd_hrt_tc),
      .rxd_hrt_attr(rxd_hrt_attr),
      .rxd_hrt_len(rxd_hrt_len),
      .rxd_hrt_la(rxd_hrt_la),
      .rxd_hrt_bc(rxd_hrt_bc),
      .rxd_hrt_arrival(rxd_hrt_arrival),
      .rxd_txa_valid(rxd_txa_valid),
      .txa_rxd_ready(txa_rxd_ready),
      .rxd_txa_sop(rxd_txa_sop),
      .rxd_txa_eop(rxd_txa_eop),
      .rxd_txa_data(rxd_txa_data),
      .rxd_atc_valid(rxd_atc_valid),
      .atc_rxd_ready(atc_rxd_ready),
      .rxd_atc_sop(rxd_atc_sop),
      .rxd_atc_eop(rxd_atc_eop),
      .rxd_atc_data(rxd_atc_data),
      .rxd_atc_func(rxd_atc_func),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func(rxd_ctl_err_func),
      .rxd_ctl_err_type(rxd_ctl_err_type),
      .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
      .ctl_func_ok(ctl_func_ok),
      .ctl_flr_busy(ctl_flr_busy),
      .ctl_ready(ctl_ready)
  );

  cm_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .flr_req(flr_req),
      .flr_done(flr_done),
      .vf_enable(vf_enable),
      .num_vfs(num_vfs),
      .pf_rid(pf_rid),
      .first_vf_offset(first_vf_offset),
      .vf_stride(vf_stride),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_func(err_func),
      .err_type(err_type),
      .err_hdr_valid(err_hdr_valid),
      .err_overflow(err_overflow),
      .err_hdr(err_hdr),
      .ctl_rid(ctl_rid),
      .ctl_ready(ctl_ready),
      .ctl_func_ok(ctl_func_ok),
      .ctl_flr_busy(ctl_flr_busy),
      .hrt_flr_done(hrt_flr_done),
      .pool_flr_done(pool_flr_done),
      .dma_flr_done(dma_flr_done),
      .msix_flr_done(msix_flr_done),
      .txa_ctl_pending(txa_ctl_pending),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func(rxd_ctl_err_func),
      .rxd_ctl_err_type(rxd_ctl_err_type),
      .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func(pool_ctl_ded_func),
      .cnd_ctl_kat_fail(cnd_ctl_kat_fail),
      .ctl_msix_err(ctl_msix_err),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .ctl_rb_hit(ctl_rb_hit),
      .ctl_rb_rdata(ctl_rb_rdata)
  );

  cm_sfe u_sfe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .src_bit(src_bit),
      .src_valid(src_valid),
      .sfe_cnd_blk_valid(sfe_cnd_blk_valid),
      .sfe_cnd_blk_last(sfe_cnd_blk_last),
      .sfe_cnd_blk_slot(sfe_cnd_blk_slot),
      .sfe_cnd_blk_seq(sfe_cnd_blk_seq),
      .sfe_cnd_blk_data(sfe_cnd_blk_data),
      .cnd_sfe_blk_take(cnd_sfe_blk_take),
      .sfe_cnd_quar(sfe_cnd_quar),
      .cnd_sfe_rel_valid(cnd_sfe_rel_valid),
      .cnd_sfe_rel_src(cnd_sfe_rel_src),
      .cnd_sfe_rel_slot(cnd_sfe_rel_slot),
      .sfe_src_state(sfe_src_state),
      .sfe_health_event(sfe_health_event),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .sfe_rb_hit(sfe_rb_hit),
      .sfe_rb_rdata(sfe_rb_rdata)
  );

  cm_cnd u_cnd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sfe_cnd_blk_valid(sfe_cnd_blk_valid),
      .sfe_cnd_blk_last(sfe_cnd_blk_last),
      .sfe_cnd_blk_slot(sfe_cnd_blk_slot),
      .sfe_cnd_blk_seq(sfe_cnd_blk_seq),
      .sfe_cnd_blk_data(sfe_cnd_blk_data),
      .cnd_sfe_blk_take(cnd_sfe_blk_take),
      .sfe_cnd_quar(sfe_cnd_quar),
      .cnd_sfe_rel_valid(cnd_sfe_rel_valid),
      .cnd_sfe_rel_src(cnd_sfe_rel_src),
      .cnd_sfe_rel_slot(cnd_sfe_rel_slot),
      .cnd_pool_valid(cnd_pool_valid),
      .pool_cnd_ready(pool_cnd_ready),
      .cnd_pool_digest(cnd_pool_digest),
      .cnd_pool_src(cnd_pool_src),
      .cnd_kat_ok(cnd_kat_ok),
      .cnd_ctl_kat_fail(cnd_ctl_kat_fail),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .cnd_rb_hit(cnd_rb_hit),
      .cnd_rb_rdata(cnd_rb_rdata)
  );

  cm_pool u_pool (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cnd_pool_valid(cnd_pool_valid),
      .pool_cnd_ready(pool_cnd_ready),
      .cnd_pool_digest(cnd_pool_digest),
      .cnd_pool_src(cnd_pool_src),
      .hrt_pool_req_valid(hrt_pool_req_valid),
      .pool_hrt_req_ready(pool_hrt_req_ready),
      .hrt_pool_req_func(hrt_pool_req_func),
      .hrt_pool_req_words(hrt_pool_req_words),
      .pool_hrt_gnt_valid(pool_hrt_gnt_valid),
      .pool_hrt_gnt_words(pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_word_valid(pool_hrt_word_valid),
      .pool_hrt_word_data(pool_hrt_word_data),
      .pool_hrt_word_bad(pool_hrt_word_bad),
      .pool_hrt_nonempty(pool_hrt_nonempty),
      .pool_hrt_level(pool_hrt_level),
      .hrt_pool_wait(hrt_pool_wait),
      .hrt_pool_act_valid(hrt_pool_act_valid),
      .hrt_pool_act_func(hrt_pool_act_func),
      .hrt_pool_claim(hrt_pool_claim),
      .dma_pool_req_valid(dma_pool_req_valid),
      .pool_dma_req_ready(pool_dma_req_ready),
      .dma_pool_req_func(dma_pool_req_func),
      .pool_dma_gnt_valid(pool_dma_gnt_valid),
      .pool_dma_gnt_ok(pool_dma_gnt_ok),
      .pool_dma_word_valid(pool_dma_word_valid),
      .pool_dma_word_data(pool_dma_word_data),
      .pool_dma_word_bad(pool_dma_word_bad),
      .pool_dma_avail(pool_dma_avail),
      .dma_pool_ring_on(dma_pool_ring_on),
      .seed_req_valid(seed_req_valid),
      .seed_req_ready(seed_req_ready),
      .seed_req_instance(seed_req_instance),
      .seed_req_gen(seed_req_gen),
      .seed_rsp_valid(seed_rsp_valid),
      .seed_rsp_ready(seed_rsp_ready),
      .seed_rsp_instance(seed_rsp_instance),
      .seed_rsp_gen(seed_rsp_gen),
      .seed_rsp_data(seed_rsp_data),
      .seed_rsp_last(seed_rsp_last),
      .seed_rsp_status(seed_rsp_status),
      .sfe_src_state(sfe_src_state),
      .ctl_func_ok(ctl_func_ok),
      .ctl_flr_busy(ctl_flr_busy),
      .pool_flr_done(pool_flr_done),
      .pool_ctl_ded_valid(pool_ctl_ded_valid),
      .pool_ctl_ded_func(pool_ctl_ded_func),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .pool_rb_hit(pool_rb_hit),
      .pool_rb_rdata(pool_rb_rdata)
  );

  cm_hrt u_hrt (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rxd_time(rxd_time),
      .rxd_hrt_valid(rxd_hrt_valid),
      .hrt_rxd_ready(hrt_rxd_ready),
      .rxd_hrt_func(rxd_hrt_func),
      .rxd_hrt_rid(rxd_hrt_rid),
      .rxd_hrt_tag(rxd_hrt_tag),
      .rxd_hrt_tc(rxd_hrt_tc),
      .rxd_hrt_attr(rxd_hrt_attr),
      .rxd_hrt_len(rxd_hrt_len),
      .rxd_hrt_la(rxd_hrt_la),
      .rxd_hrt_bc(rxd_hrt_bc),
      .rxd_hrt_arrival(rxd_hrt_arrival),
      .hrt_pool_req_valid(hrt_pool_req_valid),
      .pool_hrt_req_ready(pool_hrt_req_ready),
      .hrt_pool_req_func(hrt_pool_req_func),
      .hrt_pool_req_words(hrt_pool_req_words),
      .pool_hrt_gnt_valid(pool_hrt_gnt_valid),
      .pool_hrt_gnt_words(pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_word_valid(pool_hrt_word_valid),
      .pool_hrt_word_data(pool_hrt_word_data),
      .pool_hrt_word_bad(pool_hrt_word_bad),
      .pool_hrt_nonempty(pool_hrt_nonempty),
      .pool_hrt_level(pool_hrt_level),
      .hrt_pool_wait(hrt_pool_wait),
      .hrt_pool_claim(hrt_pool_claim),
      .hrt_pool_act_valid(hrt_pool_act_valid),
      .hrt_pool_act_func(hrt_pool_act_func),
      .hrt_txa_exp_valid(hrt_txa_exp_valid),
      .txa_hrt_exp_ready(txa_hrt_exp_ready),
      .hrt_txa_exp_sop(hrt_txa_exp_sop),
      .hrt_txa_exp_eop(hrt_txa_exp_eop),
      .hrt_txa_exp_data(hrt_txa_exp_data),
      .hrt_txa_valid(hrt_txa_valid),
      .txa_hrt_ready(txa_hrt_ready),
      .hrt_txa_sop(hrt_txa_sop),
      .hrt_txa_eop(hrt_txa_eop),
      .hrt_txa_data(hrt_txa_data),
      .sfe_src_state(sfe_src_state),
      .cnd_kat_ok(cnd_kat_ok),
      .ctl_flr_busy(ctl_flr_busy),
      .hrt_flr_done(hrt_flr_done),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .hrt_rb_hit(hrt_rb_hit),
      .hrt_rb_rdata(hrt_rb_rdata)
  );

  cm_dma u_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .dma_rb_hit(dma_rb_hit),
      .dma_rb_rdata(dma_rb_rdata),
      .bus_master_en(bus_master_en),
      .ats_en(ats_en_q),
      .ctl_flr_busy(ctl_flr_busy),
      .dma_flr_done(dma_flr_done),
      .dma_pool_req_valid(dma_pool_req_valid),
      .pool_dma_req_ready(pool_dma_req_ready),
      .dma_pool_req_func(dma_pool_req_func),
      .pool_dma_gnt_valid(pool_dma_gnt_valid),
      .pool_dma_gnt_ok(pool_dma_gnt_ok),
      .pool_dma_word_valid(pool_dma_word_valid),
      .pool_dma_word_data(pool_dma_word_data),
      .pool_dma_word_bad(pool_dma_word_bad),
      .pool_dma_avail(pool_dma_avail),
      .dma_pool_ring_on(dma_pool_ring_on),
      .dma_atc_lk_valid(dma_atc_lk_valid),
      .atc_dma_lk_ready(atc_dma_lk_ready),
      .dma_atc_lk_kind(dma_atc_lk_kind),
      .dma_atc_lk_func(dma_atc_lk_func),
      .dma_atc_lk_page(dma_atc_lk_page),
      .atc_dma_an_valid(atc_dma_an_valid),
      .atc_dma_an_hit(atc_dma_an_hit),
      .atc_dma_an_untr(atc_dma_an_untr),
      .atc_dma_an_addr(atc_dma_an_addr),
      .atc_dma_an_seq(atc_dma_an_seq),
      .atc_dma_fill(atc_dma_fill),
      .atc_dma_clear(atc_dma_clear),
      .atc_dma_stop_valid(atc_dma_stop_valid),
      .atc_dma_stop_func(atc_dma_stop_func),
      .atc_dma_stop_cause(atc_dma_stop_cause),
      .atc_dma_stop_page(atc_dma_stop_page),
      .dma_atc_ring_on(dma_atc_ring_on),
      .dma_atc_oldest(dma_atc_oldest),
      .dma_msix_valid(dma_msix_valid),
      .dma_msix_func(dma_msix_func),
      .dma_msix_vec(dma_msix_vec),
      .dma_txa_valid(dma_txa_valid),
      .txa_dma_ready(txa_dma_ready),
      .dma_txa_sop(dma_txa_sop),
      .dma_txa_eop(dma_txa_eop),
      .dma_txa_data(dma_txa_data),
      .txa_dma_done(txa_dma_done),
      .txa_dma_sent(txa_dma_sent)
  );

  cm_atc u_atc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .atc_rb_hit(atc_rb_hit),
      .atc_rb_rdata(atc_rb_rdata),
      .ats_en(ats_en_q),
      .bus_master_en(bus_master_en),
      .ctl_flr_busy(ctl_flr_busy),
      .rxd_atc_valid(rxd_atc_valid),
      .atc_rxd_ready(atc_rxd_ready),
      .rxd_atc_sop(rxd_atc_sop),
      .rxd_atc_eop(rxd_atc_eop),
      .rxd_atc_data(rxd_atc_data),
      .rxd_atc_func(rxd_atc_func),
      .dma_atc_lk_valid(dma_atc_lk_valid),
      .atc_dma_lk_ready(atc_dma_lk_ready),
      .dma_atc_lk_kind(dma_atc_lk_kind),
      .dma_atc_lk_func(dma_atc_lk_func),
      .dma_atc_lk_page(dma_atc_lk_page),
      .atc_dma_an_valid(atc_dma_an_valid),
      .atc_dma_an_hit(atc_dma_an_hit),
      .atc_dma_an_untr(atc_dma_an_untr),
      .atc_dma_an_addr(atc_dma_an_addr),
      .atc_dma_an_seq(atc_dma_an_seq),
      .atc_dma_fill(atc_dma_fill),
      .atc_dma_clear(atc_dma_clear),
      .atc_dma_stop_valid(atc_dma_stop_valid),
      .atc_dma_stop_func(atc_dma_stop_func),
      .atc_dma_stop_cause(atc_dma_stop_cause),
      .atc_dma_stop_page(atc_dma_stop_page),
      .dma_atc_ring_on(dma_atc_ring_on),
      .dma_atc_oldest(dma_atc_oldest),
      .atc_txa_req_valid(atc_txa_req_valid),
      .txa_atc_req_ready(txa_atc_req_ready),
      .atc_txa_req_sop(atc_txa_req_sop),
      .atc_txa_req_eop(atc_txa_req_eop),
      .atc_txa_req_data(atc_txa_req_data),
      .atc_txa_inv_valid(atc_txa_inv_valid),
      .txa_atc_inv_ready(txa_atc_inv_ready),
      .atc_txa_inv_sop(atc_txa_inv_sop),
      .atc_txa_inv_eop(atc_txa_inv_eop),
      .atc_txa_inv_data(atc_txa_inv_data),
      .txa_atc_req_done(txa_atc_req_done),
      .txa_atc_req_sent(txa_atc_req_sent),
      .txa_atc_req_func(txa_atc_req_func),
      .txa_atc_req_tag(txa_atc_req_tag),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr)
  );

  cm_msix u_msix (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .msix_rb_hit(msix_rb_hit),
      .msix_rb_rdata(msix_rb_rdata),
      .msix_en(msix_en),
      .msix_fmask(msix_fmask),
      .bus_master_en(bus_master_en),
      .ctl_flr_busy(ctl_flr_busy),
      .msix_flr_done(msix_flr_done),
      .dma_msix_valid(dma_msix_valid),
      .dma_msix_func(dma_msix_func),
      .dma_msix_vec(dma_msix_vec),
      .sfe_health_event(sfe_health_event),
      .ctl_msix_err(ctl_msix_err),
      .msix_txa_valid(msix_txa_valid),
      .txa_msix_ready(txa_msix_ready),
      .msix_txa_sop(msix_txa_sop),
      .msix_txa_eop(msix_txa_eop),
      .msix_txa_data(msix_txa_data),
      .txa_msix_done(txa_msix_done),
      .txa_msix_sent(txa_msix_sent)
  );

  cm_txa u_txa (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sop(tx_sop),
      .tx_eop(tx_eop),
      .tx_data(tx_data),
      .cred_ph_limit(cred_ph_limit),
      .cred_pd_limit(cred_pd_limit),
      .cred_nph_limit(cred_nph_limit),
      .cred_npd_limit(cred_npd_limit),
      .cred_cplh_limit(cred_cplh_limit),
      .cred_cpld_limit(cred_cpld_limit),
      .cred_ph_inf(cred_ph_inf),
      .cred_pd_inf(cred_pd_inf),
      .cred_nph_inf(cred_nph_inf),
      .cred_npd_inf(cred_npd_inf),
      .cred_cplh_inf(cred_cplh_inf),
      .cred_cpld_inf(cred_cpld_inf),
      .rxd_txa_valid(rxd_txa_valid),
      .txa_rxd_ready(txa_rxd_ready),
      .rxd_txa_sop(rxd_txa_sop),
      .rxd_txa_eop(rxd_txa_eop),
      .rxd_txa_data(rxd_txa_data),
      .hrt_txa_valid(hrt_txa_valid),
      .txa_hrt_ready(txa_hrt_ready),
      .hrt_txa_sop(hrt_txa_sop),
      .hrt_txa_eop(hrt_txa_eop),
      .hrt_txa_data(hrt_txa_data),
      .hrt_txa_exp_valid(hrt_txa_exp_valid),
      .txa_hrt_exp_ready(txa_hrt_exp_ready),
      .hrt_txa_exp_sop(hrt_txa_exp_sop),
      .hrt_txa_exp_eop(hrt_txa_exp_eop),
      .hrt_txa_exp_data(hrt_txa_exp_data),
      .dma_txa_valid(dma_txa_valid),
      .txa_dma_ready(txa_dma_ready),
      .dma_txa_sop(dma_txa_sop),
      .dma_txa_eop(dma_txa_eop),
      .dma_txa_data(dma_txa_data),
      .msix_txa_valid(msix_txa_valid),
      .txa_msix_ready(txa_msix_ready),
      .msix_txa_sop(msix_txa_sop),
      .msix_txa_eop(msix_txa_eop),
      .msix_txa_data(msix_txa_data),
      .atc_txa_inv_valid(atc_txa_inv_valid),
      .txa_atc_inv_ready(txa_atc_inv_ready),
      .atc_txa_inv_sop(atc_txa_inv_sop),
      .atc_txa_inv_eop(atc_txa_inv_eop),
      .atc_txa_inv_data(atc_txa_inv_data),
      .atc_txa_req_valid(atc_txa_req_valid),
      .txa_atc_req_ready(txa_atc_req_ready),
      .atc_txa_req_sop(atc_txa_req_sop),
      .atc_txa_req_eop(atc_txa_req_eop),
      .atc_txa_req_data(atc_txa_req_data),
      .bus_master_en(bus_master_en),
      .ats_en(ats_en_q),
      .ctl_flr_busy(ctl_flr_busy),
      .ctl_rid(ctl_rid),
      .txa_ctl_pending(txa_ctl_pending),
      .txa_dma_done(txa_dma_done),
      .txa_dma_sent(txa_dma_sent),
      .txa_msix_done(txa_msix_done),
      .txa_msix_sent(txa_msix_sent),
      .txa_atc_req_done(txa_atc_req_done),
      .txa_atc_req_sent(txa_atc_req_sent),
      .txa_atc_req_func(txa_atc_req_func),
      .txa_atc_req_tag(txa_atc_req_tag)
  );

endmodule
