// CTR_DRBG engine top level: 33 AES-256 instances reseeded through a seed port.
`include "cm_drbg_widths.vh"

module cm_drbg (
    input  wire                          clk,
    input  wire                          rst_n,
    // Commands
    input  wire                          cmd_valid,
    output wire                          cmd_ready,
    input  wire                          cmd_sop,
    input  wire                          cmd_eop,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] cmd_data,
    // Responses
    output wire                          rsp_valid,
    input  wire                          rsp_ready,
    output wire [  `CM_DRBG_BLOCK_W-1:0] rsp_data,
    output wire [   `CM_DRBG_INST_W-1:0] rsp_instance,
    output wire [    `CM_DRBG_TAG_W-1:0] rsp_tag,
    output wire                          rsp_last,
    output wire [ `CM_DRBG_STATUS_W-1:0] rsp_status,
    // Seed requests
    output wire                          seed_req_valid,
    input  wire                          seed_req_ready,
    output wire [   `CM_DRBG_INST_W-1:0] seed_req_instance,
    output wire                          seed_req_gen,
    // Seed answers
    input  wire                          seed_rsp_valid,
    output wire                          seed_rsp_ready,
    input  wire [   `CM_DRBG_INST_W-1:0] seed_rsp_instance,
    input  wire                          seed_rsp_gen,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] seed_rsp_data,
    input  wire                          seed_rsp_last,
    input  wire [`CM_DRBG_SEED_ST_W-1:0] seed_rsp_status,
    // Registers
    input  wire                          reg_valid,
    output wire                          reg_ready,
    input  wire                          reg_write,
    input  wire [   `CM_DRBG_REG_AW-1:0] reg_addr,
    input  wire [                  31:0] reg_wdata,
    output wire                          reg_rvalid,
    output wire [                  31:0] reg_rdata,
    // FLR
    input  wire [    `CM_DRBG_NFUNC-1:0] flr_req,
    output wire [    `CM_DRBG_NFUNC-1:0] flr_done,
    // Errors
    output wire                          err_valid,
    output wire [   `CM_DRBG_INST_W-1:0] err_instance,
    output wire [    `CM_DRBG_ERR_W-1:0] err_cause,
    output wire                          kat_fail
);

  // The shared include holds more fields than the top uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // RESET
  wire                                      rst_sync_n;

  // COMMAND INTAKE
  wire [                 CM_DRBG_NINST-1:0] dcmd_dseq_pend;
  wire                                      dcmd_dseq_desc_valid;
  wire [                  CM_DRBG_OP_W-1:0] dcmd_dseq_desc_op;
  wire [                 CM_DRBG_TAG_W-1:0] dcmd_dseq_desc_tag;
  wire [               CM_DRBG_COUNT_W-1:0] dcmd_dseq_desc_count;
  wire                                      dcmd_dseq_desc_pr;
  wire                                      dcmd_dseq_desc_str;
  wire [                CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot;
  wire [               CM_DRBG_BLOCK_W-1:0] dcmd_dseq_str_data;
  wire                                      dcmd_drsp_valid;
  wire [                CM_DRBG_INST_W-1:0] dcmd_drsp_instance;
  wire [                 CM_DRBG_TAG_W-1:0] dcmd_drsp_tag;
  wire [              CM_DRBG_STATUS_W-1:0] dcmd_drsp_status;
  wire [                 CM_DRBG_CTR_W-1:0] dcmd_interval;
  wire [             CM_DRBG_TIMEOUT_W-1:0] dcmd_seed_timeout;
  wire                                      dcmd_kat_run;
  wire                                      dcmd_idle;
  wire [                 CM_DRBG_NFUNC-1:0] dcmd_flr_done;
  wire                                      dcmd_dkat_ready;

  // SEQUENCER
  wire                                      dseq_dcmd_start_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance;
  wire                                      dseq_dcmd_done_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance;
  wire                                      dseq_dcmd_str_valid;
  wire [                CM_DRBG_SLOT_W-1:0] dseq_dcmd_str_slot;
  wire [                               1:0] dseq_dcmd_str_beat;
  wire                                      dseq_dstate_rd_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_dstate_rd_row;
  wire                                      dseq_dstate_wr_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_dstate_wr_row;
  wire [                 CM_DRBG_KEY_W-1:0] dseq_dstate_wr_key;
  wire [               CM_DRBG_BLOCK_W-1:0] dseq_dstate_wr_v;
  wire                                      dseq_daes_valid;
  wire [                 CM_DRBG_KEY_W-1:0] dseq_daes_key;
  wire [               CM_DRBG_BLOCK_W-1:0] dseq_daes_block;
  wire [                CM_DRBG_META_W-1:0] dseq_daes_meta;
  wire                                      dseq_dseed_req_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_dseed_req_instance;
  wire [                 CM_DRBG_BUF_W-1:0] dseq_dseed_sel;
  wire                                      dseq_dseed_rel_valid;
  wire [                 CM_DRBG_BUF_W-1:0] dseq_dseed_rel_buf;
  wire                                      dseq_drsp_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] dseq_drsp_data;
  wire [                CM_DRBG_INST_W-1:0] dseq_drsp_instance;
  wire [                 CM_DRBG_TAG_W-1:0] dseq_drsp_tag;
  wire                                      dseq_drsp_last;
  wire [              CM_DRBG_STATUS_W-1:0] dseq_drsp_status;
  wire                                      dseq_drsp_block;
  wire                                      dseq_dkat_ready;
  wire                                      dseq_dkat_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] dseq_dkat_block;
  wire [CM_DRBG_NINST*CM_DRBG_ISTATE_W-1:0] dseq_inst_state;
  wire                                      dseq_idle;
  wire [                 CM_DRBG_NFUNC-1:0] dseq_flr_done;
  wire                                      dseq_err_valid;
  wire [                CM_DRBG_INST_W-1:0] dseq_err_instance;

  // AES PIPELINE
  wire                                      daes_dseq_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] daes_dseq_block;
  wire [                CM_DRBG_META_W-1:0] daes_dseq_meta;

  // STATE STORE
  wire                                      dstate_dseq_rd_ready;
  wire                                      dstate_dseq_rd_valid;
  wire [                 CM_DRBG_KEY_W-1:0] dstate_dseq_rd_key;
  wire [               CM_DRBG_BLOCK_W-1:0] dstate_dseq_rd_v;
  wire                                      dstate_dseq_rd_double;
  wire                                      dstate_init_done;
  wire                                      dstate_stat_single;
  wire                                      dstate_stat_double;

  // SEED FETCH
  wire                                      dseed_dseq_done_valid;
  wire [                CM_DRBG_INST_W-1:0] dseed_dseq_done_instance;
  wire                                      dseed_dseq_done_ok;
  wire [                 CM_DRBG_BUF_W-1:0] dseed_dseq_done_buf;
  wire [                CM_DRBG_SEED_W-1:0] dseed_dseq_seed;
  wire                                      dseed_dkat_req_valid;
  wire                                      dseed_dkat_req_gen;
  wire [                 CM_DRBG_NFUNC-1:0] dseed_flr_done;
  wire                                      dseed_idle;
  wire                                      dseed_stat_used;
  wire                                      dseed_stat_fail;
  wire                                      dseed_stat_late;

  // RESPONSE
  wire                                      drsp_dseq_free;
  wire                                      drsp_dcmd_ready;
  wire                                      drsp_dkat_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] drsp_dkat_data;
  wire                                      drsp_dkat_last;
  wire [              CM_DRBG_STATUS_W-1:0] drsp_dkat_status;
  wire                                      drsp_stat_valid;
  wire [              CM_DRBG_STATUS_W-1:0] drsp_stat_status;
  wire                                      drsp_stat_block;
  wire [                 CM_DRBG_NFUNC-1:0] drsp_flr_done;
  wire                                      drsp_idle;

  // SELF-TEST
  wire                                      dkat_dcmd_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] dkat_dcmd_data;
  wire                                      dkat_dcmd_sop;
  wire                                      dkat_dcmd_eop;
  wire                                      dkat_dseed_valid;
  wire [               CM_DRBG_BLOCK_W-1:0] dkat_dseed_data;
  wire                                      dkat_dseed_last;
  wire [             CM_DRBG_SEED_ST_W-1:0] dkat_dseed_status;
  wire                                      dkat_dseed_gen;
  wire                                      dkat_dseq_valid;
  wire [                 CM_DRBG_KEY_W-1:0] dkat_dseq_key;
  wire [               CM_DRBG_BLOCK_W-1:0] dkat_dseq_block;
  wire                                      dkat_busy;
  wire                                      dkat_fail;
  wire                                      dkat_err_valid;

  // TOP
  wire                                      engine_idle;
  reg  [                 CM_DRBG_NFUNC-1:0] flr_req_q;
  reg  [                 CM_DRBG_NFUNC-1:0] flr_done_q;
  reg                                       err_valid_q;
  reg  [                CM_DRBG_INST_W-1:0] err_instance_q;
  reg  [                 CM_DRBG_ERR_W-1:0] err_cause_q;

  // RESET
  cm_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst_n_sync(rst_sync_n)
  );

  // IDLE, FLR DONE AND ERROR EVENTS
  assign engine_idle = dcmd_idle & dseq_idle & dseed_idle & drsp_idle;

  // The units see the FLR requests one cycle late and all in the same cycle,
  // because the input arrives late in the cycle and fans out into the
  // control of every unit. flr_done still falls in the cycle after flr_req.
  // A self-test failure and a double error never fall in one cycle, because
  // the self-test runs with every other instance idle and reports its own
  // double error one response later. The self-test event wins regardless.
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      flr_req_q      <= {CM_DRBG_NFUNC{1'b0}};
      flr_done_q     <= {CM_DRBG_NFUNC{1'b0}};
      err_valid_q    <= 1'b0;
      err_instance_q <= {CM_DRBG_INST_W{1'b0}};
      err_cause_q    <= {CM_DRBG_ERR_W{1'b0}};
    end else begin
      flr_req_q <= flr_req;
      flr_done_q  <= flr_req & flr_req_q & dcmd_flr_done & dseq_flr_done & dseed_flr_done &
          drsp_flr_done;
      err_valid_q <= dkat_err_valid | dseq_err_valid;
      if (dkat_err_valid) begin
        err_instance_q <= CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
        err_cause_q    <= CM_DRBG_ERR_KAT;
      end else if (dseq_err_valid) begin
        err_instance_q <= dseq_err_instance;
        err_cause_q    <= CM_DRBG_ERR_DED;
      end
    end
  end

  assign flr_done     = flr_done_q;
  assign err_valid    = err_valid_q;
  assign err_instance = err_instance_q;
  assign err_cause    = err_cause_q;
  assign kat_fail     = dkat_fail;

  // COMMAND INTAKE
  cm_dcmd u_dcmd (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cmd_valid               (cmd_valid),
      .cmd_ready               (cmd_ready),
      .cmd_sop                 (cmd_sop),
      .cmd_eop                 (cmd_eop),
      .cmd_data                (cmd_data),
      .reg_valid               (reg_valid),
      .reg_ready               (reg_ready),
      .reg_write               (reg_write),
      .reg_addr                (reg_addr),
      .reg_wdata               (reg_wdata),
      .reg_rvalid              (reg_rvalid),
      .reg_rdata               (reg_rdata),
      .flr_req                 (flr_req_q),
      .flr_done                (flr_done_q),
      .dkat_dcmd_valid         (dkat_dcmd_valid),
      .dcmd_dkat_ready         (dcmd_dkat_ready),
      .dkat_dcmd_data          (dkat_dcmd_data),
      .dkat_dcmd_sop           (dkat_dcmd_sop),
      .dkat_dcmd_eop           (dkat_dcmd_eop),
      .dkat_busy               (dkat_busy),
      .dkat_fail               (dkat_fail),
      .dcmd_dseq_pend          (dcmd_dseq_pend),
      .dseq_dcmd_start_valid   (dseq_dcmd_start_valid),
      .dseq_dcmd_start_instance(dseq_dcmd_start_instance),
      .dcmd_dseq_desc_valid    (dcmd_dseq_desc_valid),
      .dcmd_dseq_desc_op       (dcmd_dseq_desc_op),
      .dcmd_dseq_desc_tag      (dcmd_dseq_desc_tag),
      .dcmd_dseq_desc_count    (dcmd_dseq_desc_count),
      .dcmd_dseq_desc_pr       (dcmd_dseq_desc_pr),
      .dcmd_dseq_desc_str      (dcmd_dseq_desc_str),
      .dcmd_dseq_desc_slot     (dcmd_dseq_desc_slot),
      .dseq_dcmd_done_valid    (dseq_dcmd_done_valid),
      .dseq_dcmd_done_instance (dseq_dcmd_done_instance),
      .dseq_dcmd_str_valid     (dseq_dcmd_str_valid),
      .dseq_dcmd_str_slot      (dseq_dcmd_str_slot),
      .dseq_dcmd_str_beat      (dseq_dcmd_str_beat),
      .dcmd_dseq_str_data      (dcmd_dseq_str_data),
      .dcmd_drsp_valid         (dcmd_drsp_valid),
      .drsp_dcmd_ready         (drsp_dcmd_ready),
      .dcmd_drsp_instance      (dcmd_drsp_instance),
      .dcmd_drsp_tag           (dcmd_drsp_tag),
      .dcmd_drsp_status        (dcmd_drsp_status),
      .dcmd_interval           (dcmd_interval),
      .dcmd_seed_timeout       (dcmd_seed_timeout),
      .dcmd_kat_run            (dcmd_kat_run),
      .dcmd_idle               (dcmd_idle),
      .dcmd_flr_done           (dcmd_flr_done),
      .engine_idle             (engine_idle),
      .dseq_inst_state         (dseq_inst_state),
      .drsp_stat_valid         (drsp_stat_valid),
      .drsp_stat_status        (drsp_stat_status),
      .drsp_stat_block         (drsp_stat_block),
      .dseed_stat_used         (dseed_stat_used),
      .dseed_stat_fail         (dseed_stat_fail),
      .dseed_stat_late         (dseed_stat_late),
      .dstate_stat_single      (dstate_stat_single),
      .dstate_stat_double      (dstate_stat_double)
  );

  // SEQUENCER
  cm_dseq u_dseq (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .flr_req                 (flr_req_q),
      .dcmd_dseq_pend          (dcmd_dseq_pend),
      .dseq_dcmd_start_valid   (dseq_dcmd_start_valid),
      .dseq_dcmd_start_instance(dseq_dcmd_start_instance),
      .dcmd_dseq_desc_valid    (dcmd_dseq_desc_valid),
      .dcmd_dseq_desc_op       (dcmd_dseq_desc_op),
      .dcmd_dseq_desc_tag      (dcmd_dseq_desc_tag),
      .dcmd_dseq_desc_count    (dcmd_dseq_desc_count),
      .dcmd_dseq_desc_pr       (dcmd_dseq_desc_pr),
      .dcmd_dseq_desc_str      (dcmd_dseq_desc_str),
      .dcmd_dseq_desc_slot     (dcmd_dseq_desc_slot),
      .dseq_dcmd_done_valid    (dseq_dcmd_done_valid),
      .dseq_dcmd_done_instance (dseq_dcmd_done_instance),
      .dseq_dcmd_str_valid     (dseq_dcmd_str_valid),
      .dseq_dcmd_str_slot      (dseq_dcmd_str_slot),
      .dseq_dcmd_str_beat      (dseq_dcmd_str_beat),
      .dcmd_dseq_str_data      (dcmd_dseq_str_data),
      .dcmd_interval           (dcmd_interval),
      .dseq_dstate_rd_valid    (dseq_dstate_rd_valid),
      .dstate_dseq_rd_ready    (dstate_dseq_rd_ready),
      .dseq_dstate_rd_row      (dseq_dstate_rd_row),
      .dstate_dseq_rd_valid    (dstate_dseq_rd_valid),
      .dstate_dseq_rd_key      (dstate_dseq_rd_key),
      .dstate_dseq_rd_v        (dstate_dseq_rd_v),
      .dstate_dseq_rd_double   (dstate_dseq_rd_double),
      .dseq_dstate_wr_valid    (dseq_dstate_wr_valid),
      .dseq_dstate_wr_row      (dseq_dstate_wr_row),
      .dseq_dstate_wr_key      (dseq_dstate_wr_key),
      .dseq_dstate_wr_v        (dseq_dstate_wr_v),
      .dseq_daes_valid         (dseq_daes_valid),
      .dseq_daes_key           (dseq_daes_key),
      .dseq_daes_block         (dseq_daes_block),
      .dseq_daes_meta          (dseq_daes_meta),
      .daes_dseq_valid         (daes_dseq_valid),
      .daes_dseq_block         (daes_dseq_block),
      .daes_dseq_meta          (daes_dseq_meta),
      .dseq_dseed_req_valid    (dseq_dseed_req_valid),
      .dseq_dseed_req_instance (dseq_dseed_req_instance),
      .dseed_dseq_done_valid   (dseed_dseq_done_valid),
      .dseed_dseq_done_instance(dseed_dseq_done_instance),
      .dseed_dseq_done_ok      (dseed_dseq_done_ok),
      .dseed_dseq_done_buf     (dseed_dseq_done_buf),
      .dseq_dseed_sel          (dseq_dseed_sel),
      .dseed_dseq_seed         (dseed_dseq_seed),
      .dseq_dseed_rel_valid    (dseq_dseed_rel_valid),
      .dseq_dseed_rel_buf      (dseq_dseed_rel_buf),
      .dseq_drsp_valid         (dseq_drsp_valid),
      .dseq_drsp_data          (dseq_drsp_data),
      .dseq_drsp_instance      (dseq_drsp_instance),
      .dseq_drsp_tag           (dseq_drsp_tag),
      .dseq_drsp_last          (dseq_drsp_last),
      .dseq_drsp_status        (dseq_drsp_status),
      .dseq_drsp_block         (dseq_drsp_block),
      .drsp_dseq_free          (drsp_dseq_free),
      .dkat_dseq_valid         (dkat_dseq_valid),
      .dseq_dkat_ready         (dseq_dkat_ready),
      .dkat_dseq_key           (dkat_dseq_key),
      .dkat_dseq_block         (dkat_dseq_block),
      .dseq_dkat_valid         (dseq_dkat_valid),
      .dseq_dkat_block         (dseq_dkat_block),
      .dseq_inst_state         (dseq_inst_state),
      .dseq_idle               (dseq_idle),
      .dseq_flr_done           (dseq_flr_done),
      .dseq_err_valid          (dseq_err_valid),
      .dseq_err_instance       (dseq_err_instance)
  );

  // AES PIPELINE
  cm_daes #(
      .META_W(CM_DRBG_META_W)
  ) u_daes (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .dseq_daes_valid(dseq_daes_valid),
      .dseq_daes_key  (dseq_daes_key),
      .dseq_daes_block(dseq_daes_block),
      .dseq_daes_meta (dseq_daes_meta),
      .daes_dseq_valid(daes_dseq_valid),
      .daes_dseq_block(daes_dseq_block),
      .daes_dseq_meta (daes_dseq_meta)
  );

  // STATE STORE
  cm_dstate u_dstate (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .dseq_dstate_rd_valid (dseq_dstate_rd_valid),
      .dstate_dseq_rd_ready (dstate_dseq_rd_ready),
      .dseq_dstate_rd_row   (dseq_dstate_rd_row),
      .dstate_dseq_rd_valid (dstate_dseq_rd_valid),
      .dstate_dseq_rd_key   (dstate_dseq_rd_key),
      .dstate_dseq_rd_v     (dstate_dseq_rd_v),
      .dstate_dseq_rd_double(dstate_dseq_rd_double),
      .dseq_dstate_wr_valid (dseq_dstate_wr_valid),
      .dseq_dstate_wr_row   (dseq_dstate_wr_row),
      .dseq_dstate_wr_key   (dseq_dstate_wr_key),
      .dseq_dstate_wr_v     (dseq_dstate_wr_v),
      .dstate_init_done     (dstate_init_done),
      .dstate_stat_single   (dstate_stat_single),
      .dstate_stat_double   (dstate_stat_double)
  );

  // SEED FETCH
  cm_dseed u_dseed (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .flr_req                 (flr_req_q),
      .seed_req_valid          (seed_req_valid),
      .seed_req_ready          (seed_req_ready),
      .seed_req_instance       (seed_req_instance),
      .seed_req_gen            (seed_req_gen),
      .seed_rsp_valid          (seed_rsp_valid),
      .seed_rsp_ready          (seed_rsp_ready),
      .seed_rsp_instance       (seed_rsp_instance),
      .seed_rsp_gen            (seed_rsp_gen),
      .seed_rsp_data           (seed_rsp_data),
      .seed_rsp_last           (seed_rsp_last),
      .seed_rsp_status         (seed_rsp_status),
      .dcmd_seed_timeout       (dcmd_seed_timeout),
      .dseq_dseed_req_valid    (dseq_dseed_req_valid),
      .dseq_dseed_req_instance (dseq_dseed_req_instance),
      .dseed_dseq_done_valid   (dseed_dseq_done_valid),
      .dseed_dseq_done_instance(dseed_dseq_done_instance),
      .dseed_dseq_done_ok      (dseed_dseq_done_ok),
      .dseed_dseq_done_buf     (dseed_dseq_done_buf),
      .dseq_dseed_sel          (dseq_dseed_sel),
      .dseed_dseq_seed         (dseed_dseq_seed),
      .dseq_dseed_rel_valid    (dseq_dseed_rel_valid),
      .dseq_dseed_rel_buf      (dseq_dseed_rel_buf),
      .dseed_dkat_req_valid    (dseed_dkat_req_valid),
      .dseed_dkat_req_gen      (dseed_dkat_req_gen),
      .dkat_dseed_valid        (dkat_dseed_valid),
      .dkat_dseed_data         (dkat_dseed_data),
      .dkat_dseed_last         (dkat_dseed_last),
      .dkat_dseed_status       (dkat_dseed_status),
      .dkat_dseed_gen          (dkat_dseed_gen),
      .dkat_busy               (dkat_busy),
      .dseed_flr_done          (dseed_flr_done),
      .dseed_idle              (dseed_idle),
      .dseed_stat_used         (dseed_stat_used),
      .dseed_stat_fail         (dseed_stat_fail),
      .dseed_stat_late         (dseed_stat_late)
  );

  // RESPONSE
  cm_drsp u_drsp (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .flr_req           (flr_req_q),
      .rsp_valid         (rsp_valid),
      .rsp_ready         (rsp_ready),
      .rsp_data          (rsp_data),
      .rsp_instance      (rsp_instance),
      .rsp_tag           (rsp_tag),
      .rsp_last          (rsp_last),
      .rsp_status        (rsp_status),
      .dseq_drsp_valid   (dseq_drsp_valid),
      .dseq_drsp_data    (dseq_drsp_data),
      .dseq_drsp_instance(dseq_drsp_instance),
      .dseq_drsp_tag     (dseq_drsp_tag),
      .dseq_drsp_last    (dseq_drsp_last),
      .dseq_drsp_status  (dseq_drsp_status),
      .dseq_drsp_block   (dseq_drsp_block),
      .drsp_dseq_free    (drsp_dseq_free),
      .dcmd_drsp_valid   (dcmd_drsp_valid),
      .drsp_dcmd_ready   (drsp_dcmd_ready),
      .dcmd_drsp_instance(dcmd_drsp_instance),
      .dcmd_drsp_tag     (dcmd_drsp_tag),
      .dcmd_drsp_status  (dcmd_drsp_status),
      .drsp_dkat_valid   (drsp_dkat_valid),
      .drsp_dkat_data    (drsp_dkat_data),
      .drsp_dkat_last    (drsp_dkat_last),
      .drsp_dkat_status  (drsp_dkat_status),
      .drsp_stat_valid   (drsp_stat_valid),
      .drsp_stat_status  (drsp_stat_status),
      .drsp_stat_block   (drsp_stat_block),
      .drsp_flr_done     (drsp_flr_done),
      .drsp_idle         (drsp_idle)
  );

  // SELF-TEST
  cm_dkat u_dkat (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .dstate_init_done    (dstate_init_done),
      .dcmd_kat_run        (dcmd_kat_run),
      .engine_idle         (engine_idle),
      .dkat_dcmd_valid     (dkat_dcmd_valid),
      .dcmd_dkat_ready     (dcmd_dkat_ready),
      .dkat_dcmd_data      (dkat_dcmd_data),
      .dkat_dcmd_sop       (dkat_dcmd_sop),
      .dkat_dcmd_eop       (dkat_dcmd_eop),
      .dseed_dkat_req_valid(dseed_dkat_req_valid),
      .dseed_dkat_req_gen  (dseed_dkat_req_gen),
      .dkat_dseed_valid    (dkat_dseed_valid),
      .dkat_dseed_data     (dkat_dseed_data),
      .dkat_dseed_last     (dkat_dseed_last),
      .dkat_dseed_status   (dkat_dseed_status),
      .dkat_dseed_gen      (dkat_dseed_gen),
      .drsp_dkat_valid     (drsp_dkat_valid),
      .drsp_dkat_data      (drsp_dkat_data),
      .drsp_dkat_last      (drsp_dkat_last),
      .drsp_dkat_status    (drsp_dkat_status),
      .dkat_dseq_valid     (dkat_dseq_valid),
      .dseq_dkat_ready     (dseq_dkat_ready),
      .dkat_dseq_key       (dkat_dseq_key),
      .dkat_dseq_block     (dkat_dseq_block),
      .dseq_dkat_valid     (dseq_dkat_valid),
      .dseq_dkat_block     (dseq_dkat_block),
      .dkat_busy           (dkat_busy),
      .dkat_fail           (dkat_fail),
      .dkat_err_valid      (dkat_err_valid)
  );

endmodule
