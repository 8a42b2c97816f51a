// RX decode: TLP parsing, request checks, register bus and hand-off to the tracker, TX and cache.
`include "cm_widths.vh"

module cm_rxd (
    input wire clk,
    input wire rst_n,

    // RX PORT
    input  wire                  rx_valid,
    output wire                  rx_ready,
    input  wire                  rx_sop,
    input  wire                  rx_eop,
    input  wire [`CM_BEAT_W-1:0] rx_data,
    input  wire [`CM_FUNC_W-1:0] rx_func,
    output wire                  rx_np_ok,

    // REGISTER BUS
    output wire                  rb_valid,
    output wire                  rb_write,
    output wire [`CM_FUNC_W-1:0] rb_func,
    output wire [          15:0] rb_addr,
    output wire [          31:0] rb_wdata,
    output wire [           3:0] rb_be,
    input  wire                  ctl_rb_hit,
    input  wire [          31:0] ctl_rb_rdata,
    input  wire                  sfe_rb_hit,
    input  wire [          31:0] sfe_rb_rdata,
    input  wire                  cnd_rb_hit,
    input  wire [          31:0] cnd_rb_rdata,
    input  wire                  pool_rb_hit,
    input  wire [          31:0] pool_rb_rdata,
    input  wire                  hrt_rb_hit,
    input  wire [          31:0] hrt_rb_rdata,
    input  wire                  dma_rb_hit,
    input  wire [          31:0] dma_rb_rdata,
    input  wire                  msix_rb_hit,
    input  wire [          31:0] msix_rb_rdata,
    input  wire                  atc_rb_hit,
    input  wire [          31:0] atc_rb_rdata,

    // HELD-READ TRACKER
    output wire                    rxd_hrt_valid,
    input  wire                    hrt_rxd_ready,
    output wire [  `CM_FUNC_W-1:0] rxd_hrt_func,
    output wire [   `CM_RID_W-1:0] rxd_hrt_rid,
    output wire [   `CM_TAG_W-1:0] rxd_hrt_tag,
    output wire [    `CM_TC_W-1:0] rxd_hrt_tc,
    output wire [  `CM_ATTR_W-1:0] rxd_hrt_attr,
    output wire [`CM_RD_LEN_W-1:0] rxd_hrt_len,
    output wire [    `CM_LA_W-1:0] rxd_hrt_la,
    output wire [    `CM_BC_W-1:0] rxd_hrt_bc,
    output wire [  `CM_TIME_W-1:0] rxd_hrt_arrival,
    output wire [  `CM_TIME_W-1:0] rxd_time,

    // TX ARBITER
    output wire                  rxd_txa_valid,
    input  wire                  txa_rxd_ready,
    output wire                  rxd_txa_sop,
    output wire                  rxd_txa_eop,
    output wire [`CM_BEAT_W-1:0] rxd_txa_data,

    // TRANSLATION CACHE
    output wire                  rxd_atc_valid,
    input  wire                  atc_rxd_ready,
    output wire                  rxd_atc_sop,
    output wire                  rxd_atc_eop,
    output wire [`CM_BEAT_W-1:0] rxd_atc_data,
    output wire [`CM_FUNC_W-1:0] rxd_atc_func,

    // FUNCTION CONTROL
    input  wire [     `CM_NFUNC-1:0] ctl_func_ok,
    input  wire [     `CM_NFUNC-1:0] ctl_flr_busy,
    input  wire                      ctl_ready,
    output wire                      rxd_ctl_err_valid,
    output wire [    `CM_FUNC_W-1:0] rxd_ctl_err_func,
    output wire [`CM_ERR_TYPE_W-1:0] rxd_ctl_err_type,
    output wire [    `CM_BEAT_W-1:0] rxd_ctl_err_hdr
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARSE
  wire                    np_start;
  wire                    atcq_push;
  wire [     CM_AQ_W-1:0] atcq_push_data;
  wire                    atcq_commit;
  wire                    atcq_rewind;
  wire                    atcq_full;
  wire                    rec_valid;
  wire                    rec_take;
  wire [   CM_BEAT_W-1:0] rec_hdr;
  wire [   CM_FUNC_W-1:0] rec_func;
  wire [CM_RB_DATA_W-1:0] rec_data;
  wire                    rec_beats_ok;
  wire                    rec_func_ok;
  wire                    rec_flr;
  wire                    rec_atc_long;
  wire                    rec_prefixed;
  wire [   CM_TIME_W-1:0] rec_time;

  wire                    rxd_run;

  cm_rxd_parse u_parse (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_valid      (rx_valid),
      .rx_ready      (rx_ready),
      .ctl_ready     (ctl_ready),
      .rxd_run       (rxd_run),
      .rx_sop        (rx_sop),
      .rx_eop        (rx_eop),
      .rx_data       (rx_data),
      .rx_func       (rx_func),
      .ctl_func_ok   (ctl_func_ok),
      .ctl_flr_busy  (ctl_flr_busy),
      .rxd_time      (rxd_time),
      .rxd_np_start  (np_start),
      .atcq_push     (atcq_push),
      .atcq_push_data(atcq_push_data),
      .atcq_commit   (atcq_commit),
      .atcq_rewind   (atcq_rewind),
      .atcq_full     (atcq_full),
      .rec_valid_q   (rec_valid),
      .rec_take      (rec_take),
      .rec_hdr_q     (rec_hdr),
      .rec_func_q    (rec_func),
      .rec_data_q    (rec_data),
      .rec_beats_ok_q(rec_beats_ok),
      .rec_func_ok_q (rec_func_ok),
      .rec_flr_q     (rec_flr),
      .rec_atc_long_q(rec_atc_long),
      .rec_prefixed_q(rec_prefixed),
      .rec_time_q    (rec_time)
  );

  // TRANSLATION QUEUE
  wire [CM_AQ_W-1:0] atcq_head;

  cm_rxd_atcq u_atcq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (atcq_push),
      .push_data(atcq_push_data),
      .commit   (atcq_commit),
      .rewind   (atcq_rewind),
      .full     (atcq_full),
      .pop_valid(rxd_atc_valid),
      .pop      (atc_rxd_ready),
      .pop_data (atcq_head)
  );

  assign rxd_atc_sop  = atcq_head[CM_AQ_SOP];
  assign rxd_atc_eop  = atcq_head[CM_AQ_EOP];
  assign rxd_atc_func = atcq_head[CM_AQ_FUNC_LO+:CM_FUNC_W];
  assign rxd_atc_data = atcq_head[CM_BEAT_W-1:0];

  // CHECK
  wire                     plan_np;
  wire                     plan_err;
  wire [CM_ERR_TYPE_W-1:0] plan_err_type;
  wire [              2:0] plan_status;
  wire                     plan_bus;
  wire                     plan_write;
  wire                     plan_two;
  wire                     plan_hrt;
  wire [             15:0] plan_addr;
  wire [              3:0] plan_fbe;
  wire [              3:0] plan_lbe;
  wire [     CM_RID_W-1:0] plan_rid;
  wire [     CM_TAG_W-1:0] plan_tag;
  wire [      CM_TC_W-1:0] plan_tc;
  wire [    CM_ATTR_W-1:0] plan_attr;
  wire [  CM_RD_LEN_W-1:0] plan_len;
  wire [      CM_LA_W-1:0] plan_la;
  wire [      CM_BC_W-1:0] plan_bc;

  cm_rxd_check u_check (
      .rec_hdr      (rec_hdr),
      .rec_func     (rec_func),
      .rec_beats_ok (rec_beats_ok),
      .rec_func_ok  (rec_func_ok),
      .rec_atc_long (rec_atc_long),
      .rec_prefixed (rec_prefixed),
      .plan_np      (plan_np),
      .plan_err     (plan_err),
      .plan_err_type(plan_err_type),
      .plan_status  (plan_status),
      .plan_bus     (plan_bus),
      .plan_write   (plan_write),
      .plan_two     (plan_two),
      .plan_hrt     (plan_hrt),
      .plan_addr    (plan_addr),
      .plan_fbe     (plan_fbe),
      .plan_lbe     (plan_lbe),
      .plan_rid     (plan_rid),
      .plan_tag     (plan_tag),
      .plan_tc      (plan_tc),
      .plan_attr    (plan_attr),
      .plan_len     (plan_len),
      .plan_la      (plan_la),
      .plan_bc      (plan_bc)
  );

  // REGISTER BUS
  wire                    res_cpl_valid;
  wire                    res_hrt_valid;
  wire [     CM_RI_W-1:0] res_info;
  wire [             2:0] res_status;
  wire [CM_RB_DATA_W-1:0] res_data;
  wire [   CM_TIME_W-1:0] res_time;
  wire                    res_flr;

  cm_rxd_rb u_rb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rec_valid),
      .in_take(rec_take),
      .in_np(plan_np),
      .in_err(plan_err),
      .in_err_type(plan_err_type),
      .in_status(plan_status),
      .in_bus(plan_bus),
      .in_write(plan_write),
      .in_two(plan_two),
      .in_hrt(plan_hrt),
      .in_flr(rec_flr),
      .in_addr(plan_addr),
      .in_fbe(plan_fbe),
      .in_lbe(plan_lbe),
      .in_wdata(rec_data),
      .in_info({rec_func, plan_rid, plan_tag, plan_tc, plan_attr, plan_la, plan_bc, plan_len}),
      .in_hdr(rec_hdr),
      .in_time(rec_time),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_hit_in({
        atc_rb_hit,
        msix_rb_hit,
        dma_rb_hit,
        hrt_rb_hit,
        pool_rb_hit,
        cnd_rb_hit,
        sfe_rb_hit,
        ctl_rb_hit
      }),
      .rb_rdata_in({
        atc_rb_rdata,
        msix_rb_rdata,
        dma_rb_rdata,
        hrt_rb_rdata,
        pool_rb_rdata,
        cnd_rb_rdata,
        sfe_rb_rdata,
        ctl_rb_rdata
      }),
      .rxd_ctl_err_valid(rxd_ctl_err_valid),
      .rxd_ctl_err_func(rxd_ctl_err_func),
      .rxd_ctl_err_type(rxd_ctl_err_type),
      .rxd_ctl_err_hdr(rxd_ctl_err_hdr),
      .res_cpl_valid(res_cpl_valid),
      .res_hrt_valid(res_hrt_valid),
      .res_info_q(res_info),
      .res_status_q(res_status),
      .res_data_q(res_data),
      .res_time_q(res_time),
      .res_flr_q(res_flr)
  );

  // NON-POSTED QUEUES
  cm_rxd_np u_np (
      .clk            (clk),
      .rst_n          (rst_n),
      .np_start       (np_start),
      .res_cpl_valid  (res_cpl_valid),
      .res_hrt_valid  (res_hrt_valid),
      .res_info       (res_info),
      .res_status     (res_status),
      .res_data       (res_data),
      .res_time       (res_time),
      .res_flr        (res_flr),
      .rxd_run        (rxd_run),
      .rx_np_ok       (rx_np_ok),
      .rxd_hrt_valid  (rxd_hrt_valid),
      .hrt_rxd_ready  (hrt_rxd_ready),
      .rxd_hrt_func   (rxd_hrt_func),
      .rxd_hrt_rid    (rxd_hrt_rid),
      .rxd_hrt_tag    (rxd_hrt_tag),
      .rxd_hrt_tc     (rxd_hrt_tc),
      .rxd_hrt_attr   (rxd_hrt_attr),
      .rxd_hrt_len    (rxd_hrt_len),
      .rxd_hrt_la     (rxd_hrt_la),
      .rxd_hrt_bc     (rxd_hrt_bc),
      .rxd_hrt_arrival(rxd_hrt_arrival),
      .rxd_txa_valid  (rxd_txa_valid),
      .txa_rxd_ready  (txa_rxd_ready),
      .rxd_txa_sop    (rxd_txa_sop),
      .rxd_txa_eop    (rxd_txa_eop),
      .rxd_txa_data   (rxd_txa_data)
  );

endmodule
