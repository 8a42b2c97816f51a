// Pool manager: 33 entropy pools in SECDED SRAM, refill, takes, seeds and zeroize.
`include "cm_widths.vh"

module cm_pool (
    input wire clk,
    input wire rst_n,

    // CONDITIONER
    input  wire                    cnd_pool_valid,
    output wire                    pool_cnd_ready,
    input  wire [`CM_DIGEST_W-1:0] cnd_pool_digest,
    input  wire [             1:0] cnd_pool_src,

    // HELD-READ TRACKER
    input  wire                             hrt_pool_req_valid,
    output wire                             pool_hrt_req_ready,
    input  wire [           `CM_FUNC_W-1:0] hrt_pool_req_func,
    input  wire [                      3:0] hrt_pool_req_words,
    output wire                             pool_hrt_gnt_valid,
    output wire [                      3:0] pool_hrt_gnt_words,
    output wire                             pool_hrt_gnt_blocked,
    output wire                             pool_hrt_word_valid,
    output wire [                     31:0] pool_hrt_word_data,
    output wire                             pool_hrt_word_bad,
    output wire [            `CM_NFUNC-1:0] pool_hrt_nonempty,
    output wire [`CM_NFUNC*`CM_LEVEL_W-1:0] pool_hrt_level,
    input  wire [            `CM_NFUNC-1:0] hrt_pool_wait,
    input  wire [            `CM_NFUNC-1:0] hrt_pool_claim,
    input  wire                             hrt_pool_act_valid,
    input  wire [           `CM_FUNC_W-1:0] hrt_pool_act_func,

    // DMA RING ENGINE
    input  wire                  dma_pool_req_valid,
    output wire                  pool_dma_req_ready,
    input  wire [`CM_FUNC_W-1:0] dma_pool_req_func,
    output wire                  pool_dma_gnt_valid,
    output wire                  pool_dma_gnt_ok,
    output wire                  pool_dma_word_valid,
    output wire [          31:0] pool_dma_word_data,
    output wire                  pool_dma_word_bad,
    output wire [ `CM_NFUNC-1:0] pool_dma_avail,
    input  wire [ `CM_NFUNC-1:0] dma_pool_ring_on,

    // SEED PORT
    input  wire                     seed_req_valid,
    output wire                     seed_req_ready,
    input  wire [   `CM_FUNC_W-1:0] seed_req_instance,
    input  wire                     seed_req_gen,
    output wire                     seed_rsp_valid,
    input  wire                     seed_rsp_ready,
    output wire [   `CM_FUNC_W-1:0] seed_rsp_instance,
    output wire                     seed_rsp_gen,
    output wire [   `CM_BEAT_W-1:0] seed_rsp_data,
    output wire                     seed_rsp_last,
    output wire [`CM_SEED_ST_W-1:0] seed_rsp_status,

    // SOURCE STATES
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    output wire                  pool_rb_hit,
    output wire [          31:0] pool_rb_rdata,

    // FUNCTION CONTROL
    input  wire [ `CM_NFUNC-1:0] ctl_func_ok,
    input  wire [ `CM_NFUNC-1:0] ctl_flr_busy,
    output wire [ `CM_NFUNC-1:0] pool_flr_done,
    output wire                  pool_ctl_ded_valid,
    output wire [`CM_FUNC_W-1:0] pool_ctl_ded_func
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [    CM_NFUNC*CM_WEIGHT_W-1:0] cfg_weight;
  wire [       CM_NFUNC*CM_CAP_W-1:0] cfg_cap;
  wire                                zero_go;
  wire                                zero_all;
  wire [               CM_FUNC_W-1:0] zero_func;
  wire                                zero_busy;
  wire [                CM_NFUNC-1:0] zeroizing;
  wire [                CM_NFUNC-1:0] zero_clear;
  wire [                CM_NFUNC-1:0] drain_busy;
  wire [                CM_NFUNC-1:0] write_busy;
  wire [     CM_NFUNC*CM_LEVEL_W-1:0] level;

  // Pending counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     CM_NFUNC*CM_LEVEL_W-1:0] pending;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                take_valid;
  wire [               CM_FUNC_W-1:0] take_func;
  wire [               CM_TAKE_W-1:0] take_words;
  wire                                hrt_job_push;
  wire                                dma_job_push;
  wire [                CM_JOB_W-1:0] job_data;
  wire                                hrt_job_full;
  wire                                dma_job_full;
  wire                                job_done;
  wire [               CM_FUNC_W-1:0] job_done_func;
  wire                                commit_valid;
  wire [               CM_FUNC_W-1:0] commit_func;
  wire                                wr_start;
  wire [               CM_FUNC_W-1:0] wr_func;
  wire [              CM_POOL_AW-1:0] wr_base;
  wire [             CM_DIGEST_W-1:0] wr_digest;
  wire [           CM_POOL_BANKS-1:0] sweep_req;
  wire [CM_POOL_BANKS*CM_BANK_AW-1:0] sweep_addr;
  wire [           CM_POOL_BANKS-1:0] sweep_gnt;
  wire                                sec_valid;
  wire                                seed_take_valid;
  wire                                seed_take_ready;
  wire [               CM_FUNC_W-1:0] seed_take_func;
  wire                                seed_gnt_valid;
  wire                                seed_gnt_ok;
  wire [                CM_NFUNC-1:0] seed_wait;
  wire [                CM_NFUNC-1:0] seed_active;
  wire                                seed_job_push;
  wire                                seed_job_full;
  wire                                seed_word_valid;
  wire [               CM_WORD_W-1:0] seed_word_data;
  wire                                seed_word_bad;
  wire                                seed_stat_valid;
  wire [               CM_FUNC_W-1:0] seed_stat_func;

  // The source of a digest does not steer the pick
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                         1:0] unused_src = cnd_pool_src;
  /* verilator lint_on UNUSEDSIGNAL */

  cm_pool_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .rb_valid       (rb_valid),
      .rb_write       (rb_write),
      .rb_func        (rb_func),
      .rb_addr        (rb_addr),
      .rb_wdata       (rb_wdata),
      .rb_be          (rb_be),
      .pool_rb_hit    (pool_rb_hit),
      .pool_rb_rdata  (pool_rb_rdata),
      .flr_busy       (ctl_flr_busy),
      .level          (level),
      .take_valid     (take_valid),
      .take_func      (take_func),
      .take_words     (take_words),
      .ded_valid      (pool_ctl_ded_valid),
      .ded_func       (pool_ctl_ded_func),
      .sec_valid      (sec_valid),
      .zero_busy      (zero_busy),
      .seed_stat_valid(seed_stat_valid),
      .seed_stat_func (seed_stat_func),
      .cfg_weight     (cfg_weight),
      .cfg_cap        (cfg_cap),
      .zero_go        (zero_go),
      .zero_all       (zero_all),
      .zero_func      (zero_func)
  );

  cm_pool_take u_take (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hrt_pool_req_valid  (hrt_pool_req_valid),
      .pool_hrt_req_ready  (pool_hrt_req_ready),
      .hrt_pool_req_func   (hrt_pool_req_func),
      .hrt_pool_req_words  (hrt_pool_req_words),
      .pool_hrt_gnt_valid  (pool_hrt_gnt_valid),
      .pool_hrt_gnt_words  (pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_nonempty   (pool_hrt_nonempty),
      .hrt_pool_claim      (hrt_pool_claim),
      .dma_pool_req_valid  (dma_pool_req_valid),
      .pool_dma_req_ready  (pool_dma_req_ready),
      .dma_pool_req_func   (dma_pool_req_func),
      .pool_dma_gnt_valid  (pool_dma_gnt_valid),
      .pool_dma_gnt_ok     (pool_dma_gnt_ok),
      .pool_dma_avail      (pool_dma_avail),
      .seed_take_valid     (seed_take_valid),
      .seed_take_ready     (seed_take_ready),
      .seed_take_func      (seed_take_func),
      .seed_gnt_valid      (seed_gnt_valid),
      .seed_gnt_ok         (seed_gnt_ok),
      .seed_wait           (seed_wait),
      .hrt_job_full        (hrt_job_full),
      .dma_job_full        (dma_job_full),
      .seed_job_full       (seed_job_full),
      .hrt_job_push        (hrt_job_push),
      .dma_job_push        (dma_job_push),
      .seed_job_push       (seed_job_push),
      .job_data            (job_data),
      .job_done            (job_done),
      .job_done_func       (job_done_func),
      .commit_valid        (commit_valid),
      .commit_func         (commit_func),
      .zeroizing           (zeroizing),
      .zero_clear          (zero_clear),
      .level               (level),
      .level_hrt           (pool_hrt_level),
      .drain_busy          (drain_busy),
      .take_valid          (take_valid),
      .take_func           (take_func),
      .take_words          (take_words)
  );

  cm_pool_drr u_drr (
      .clk               (clk),
      .rst_n             (rst_n),
      .cnd_pool_valid    (cnd_pool_valid),
      .pool_cnd_ready    (pool_cnd_ready),
      .cnd_pool_digest   (cnd_pool_digest),
      .hrt_pool_wait     (hrt_pool_wait),
      .hrt_pool_act_valid(hrt_pool_act_valid),
      .hrt_pool_act_func (hrt_pool_act_func),
      .dma_pool_ring_on  (dma_pool_ring_on),
      .seed_active       (seed_active),
      .flr_busy          (ctl_flr_busy),
      .cfg_weight        (cfg_weight),
      .cfg_cap           (cfg_cap),
      .level             (level),
      .zeroizing         (zeroizing),
      .zero_clear        (zero_clear),
      .pending           (pending),
      .write_busy        (write_busy),
      .wr_start          (wr_start),
      .wr_func           (wr_func),
      .wr_base           (wr_base),
      .wr_digest         (wr_digest),
      .commit_valid      (commit_valid),
      .commit_func       (commit_func)
  );

  cm_pool_zero u_zero (
      .clk          (clk),
      .rst_n        (rst_n),
      .zero_go      (zero_go),
      .zero_all     (zero_all),
      .zero_func    (zero_func),
      .flr_busy     (ctl_flr_busy),
      .drain_busy   (drain_busy),
      .write_busy   (write_busy),
      .zeroizing    (zeroizing),
      .zero_clear   (zero_clear),
      .pool_flr_done(pool_flr_done),
      .zero_busy    (zero_busy),
      .sweep_req    (sweep_req),
      .sweep_addr   (sweep_addr),
      .sweep_gnt    (sweep_gnt)
  );

  cm_pool_sram u_sram (
      .clk                (clk),
      .rst_n              (rst_n),
      .hrt_job_push       (hrt_job_push),
      .dma_job_push       (dma_job_push),
      .seed_job_push      (seed_job_push),
      .job_data           (job_data),
      .hrt_job_full       (hrt_job_full),
      .dma_job_full       (dma_job_full),
      .seed_job_full      (seed_job_full),
      .job_done           (job_done),
      .job_done_func      (job_done_func),
      .wr_start           (wr_start),
      .wr_func            (wr_func),
      .wr_base            (wr_base),
      .wr_digest          (wr_digest),
      .commit_valid       (commit_valid),
      .commit_func        (commit_func),
      .sweep_req          (sweep_req),
      .sweep_addr         (sweep_addr),
      .sweep_gnt          (sweep_gnt),
      .pool_hrt_word_valid(pool_hrt_word_valid),
      .pool_hrt_word_data (pool_hrt_word_data),
      .pool_hrt_word_bad  (pool_hrt_word_bad),
      .pool_dma_word_valid(pool_dma_word_valid),
      .pool_dma_word_data (pool_dma_word_data),
      .pool_dma_word_bad  (pool_dma_word_bad),
      .seed_word_valid    (seed_word_valid),
      .seed_word_data     (seed_word_data),
      .seed_word_bad      (seed_word_bad),
      .ded_valid          (pool_ctl_ded_valid),
      .ded_func           (pool_ctl_ded_func),
      .sec_valid          (sec_valid)
  );

  cm_pool_seed u_seed (
      .clk              (clk),
      .rst_n            (rst_n),
      .seed_req_valid   (seed_req_valid),
      .seed_req_ready   (seed_req_ready),
      .seed_req_instance(seed_req_instance),
      .seed_req_gen     (seed_req_gen),
      .seed_rsp_valid   (seed_rsp_valid),
      .seed_rsp_ready   (seed_rsp_ready),
      .seed_rsp_instance(seed_rsp_instance),
      .seed_rsp_gen     (seed_rsp_gen),
      .seed_rsp_data    (seed_rsp_data),
      .seed_rsp_last    (seed_rsp_last),
      .seed_rsp_status  (seed_rsp_status),
      .sfe_src_state    (sfe_src_state),
      .ctl_func_ok      (ctl_func_ok),
      .flr_busy         (ctl_flr_busy),
      .zeroizing        (zeroizing),
      .hrt_pool_claim   (hrt_pool_claim),
      .level            (level),
      .seed_take_valid  (seed_take_valid),
      .seed_take_ready  (seed_take_ready),
      .seed_take_func   (seed_take_func),
      .seed_gnt_valid   (seed_gnt_valid),
      .seed_gnt_ok      (seed_gnt_ok),
      .seed_wait        (seed_wait),
      .seed_active      (seed_active),
      .seed_word_valid  (seed_word_valid),
      .seed_word_data   (seed_word_data),
      .seed_word_bad    (seed_word_bad),
      .seed_stat_valid  (seed_stat_valid),
      .seed_stat_func   (seed_stat_func)
  );

endmodule
