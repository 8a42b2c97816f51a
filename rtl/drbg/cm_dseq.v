// CTR_DRBG sequencer: starts commands, loads passes, issues blocks to the AES pipeline and collects them.
`include "cm_drbg_widths.vh"

module cm_dseq (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // COMMAND INTAKE
    input  wire [  `CM_DRBG_NINST-1:0] dcmd_dseq_pend,
    output wire                        dseq_dcmd_start_valid,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance,
    input  wire                        dcmd_dseq_desc_valid,
    input  wire [   `CM_DRBG_OP_W-1:0] dcmd_dseq_desc_op,
    input  wire [  `CM_DRBG_TAG_W-1:0] dcmd_dseq_desc_tag,
    input  wire [`CM_DRBG_COUNT_W-1:0] dcmd_dseq_desc_count,
    input  wire                        dcmd_dseq_desc_pr,
    input  wire                        dcmd_dseq_desc_str,
    input  wire [ `CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot,
    output wire                        dseq_dcmd_done_valid,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance,
    output wire                        dseq_dcmd_str_valid,
    output wire [ `CM_DRBG_SLOT_W-1:0] dseq_dcmd_str_slot,
    output wire [                 1:0] dseq_dcmd_str_beat,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dcmd_dseq_str_data,
    input  wire [  `CM_DRBG_CTR_W-1:0] dcmd_interval,

    // STATE STORE
    output wire                        dseq_dstate_rd_valid,
    input  wire                        dstate_dseq_rd_ready,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_rd_row,
    input  wire                        dstate_dseq_rd_valid,
    input  wire [  `CM_DRBG_KEY_W-1:0] dstate_dseq_rd_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dstate_dseq_rd_v,
    input  wire                        dstate_dseq_rd_double,
    output wire                        dseq_dstate_wr_valid,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_wr_row,
    output wire [  `CM_DRBG_KEY_W-1:0] dseq_dstate_wr_key,
    output wire [`CM_DRBG_BLOCK_W-1:0] dseq_dstate_wr_v,

    // AES PIPELINE
    output wire                        dseq_daes_valid,
    output wire [  `CM_DRBG_KEY_W-1:0] dseq_daes_key,
    output wire [`CM_DRBG_BLOCK_W-1:0] dseq_daes_block,
    output wire [ `CM_DRBG_META_W-1:0] dseq_daes_meta,
    input  wire                        daes_dseq_valid,
    input  wire [`CM_DRBG_BLOCK_W-1:0] daes_dseq_block,
    input  wire [ `CM_DRBG_META_W-1:0] daes_dseq_meta,

    // SEED FETCH
    output wire                       dseq_dseed_req_valid,
    output wire [`CM_DRBG_INST_W-1:0] dseq_dseed_req_instance,
    input  wire                       dseed_dseq_done_valid,
    input  wire [`CM_DRBG_INST_W-1:0] dseed_dseq_done_instance,
    input  wire                       dseed_dseq_done_ok,
    input  wire [ `CM_DRBG_BUF_W-1:0] dseed_dseq_done_buf,
    output wire [ `CM_DRBG_BUF_W-1:0] dseq_dseed_sel,
    input  wire [`CM_DRBG_SEED_W-1:0] dseed_dseq_seed,
    output wire                       dseq_dseed_rel_valid,
    output wire [ `CM_DRBG_BUF_W-1:0] dseq_dseed_rel_buf,

    // RESPONSE
    output wire                         dseq_drsp_valid,
    output wire [ `CM_DRBG_BLOCK_W-1:0] dseq_drsp_data,
    output wire [  `CM_DRBG_INST_W-1:0] dseq_drsp_instance,
    output wire [   `CM_DRBG_TAG_W-1:0] dseq_drsp_tag,
    output wire                         dseq_drsp_last,
    output wire [`CM_DRBG_STATUS_W-1:0] dseq_drsp_status,
    output wire                         dseq_drsp_block,
    input  wire                         drsp_dseq_free,

    // SELF-TEST
    input  wire                        dkat_dseq_valid,
    output wire                        dseq_dkat_ready,
    input  wire [  `CM_DRBG_KEY_W-1:0] dkat_dseq_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dkat_dseq_block,
    output wire                        dseq_dkat_valid,
    output wire [`CM_DRBG_BLOCK_W-1:0] dseq_dkat_block,

    // STATUS
    output wire [`CM_DRBG_NINST*`CM_DRBG_ISTATE_W-1:0] dseq_inst_state,
    output wire                                        dseq_idle,
    output wire [                  `CM_DRBG_NFUNC-1:0] dseq_flr_done,
    output wire                                        dseq_err_valid,
    output wire [                 `CM_DRBG_INST_W-1:0] dseq_err_instance
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;
  localparam BW = CM_DRBG_BLOCK_W;

  // META WORD
  // {data 128, kind 3, status 3, tag 8, last 1, update index 2, item 2, lane 1, instance 6}
  localparam M_INST = 0;
  localparam M_LANE = M_INST + CM_DRBG_INST_W;
  localparam M_ITEM = M_LANE + 1;
  localparam M_INDEX = M_ITEM + CM_DSEQ_ITEM_W;
  localparam M_LAST = M_INDEX + 2;
  localparam M_TAG = M_LAST + 1;
  localparam M_STATUS = M_TAG + CM_DRBG_TAG_W;
  localparam M_KIND = M_STATUS + CM_DRBG_STATUS_W;
  localparam M_DATA = M_KIND + CM_DSEQ_KIND_W;

  // START
  wire                          pick_valid;
  wire [    CM_DRBG_INST_W-1:0] pick_instance;
  wire                          dec_valid;
  wire [    CM_DRBG_INST_W-1:0] dec_instance;
  wire [   CM_DSEQ_PHASE_W-1:0] dec_phase;
  wire [    CM_DSEQ_KIND_W-1:0] dec_kind;
  wire [  CM_DRBG_STATUS_W-1:0] dec_status;
  wire [     CM_DRBG_TAG_W-1:0] dec_tag;
  wire [   CM_DRBG_COUNT_W-1:0] dec_count;
  wire                          dec_str;
  wire [    CM_DRBG_SLOT_W-1:0] dec_slot;
  wire                          dec_zero;
  wire [    CM_DRBG_INST_W-1:0] count_rd_instance;
  wire [     CM_DRBG_CTR_W-1:0] count_rd;
  wire                          start_busy;

  // TABLES
  wire [                 N-1:0] start_ok;
  wire [                 N-1:0] wait_u;
  wire [                 N-1:0] wait_o;
  wire [                 N-1:0] zero_pend;
  wire [                 N-1:0] phase_idle;
  wire [                 N-1:0] pipe_empty;
  wire [  N*CM_DSEQ_KIND_W-1:0] kind_flat;
  wire [N*CM_DRBG_STATUS_W-1:0] status_flat;
  wire [   N*CM_DRBG_TAG_W-1:0] tag_flat;
  wire [ N*CM_DRBG_COUNT_W-1:0] count_flat;
  wire [                 N-1:0] str_flat;
  wire [  N*CM_DRBG_SLOT_W-1:0] slot_flat;
  wire [   N*CM_DRBG_BUF_W-1:0] buf_flat;

  // LOADER
  wire                          load_pick_valid;
  wire [    CM_DRBG_INST_W-1:0] load_pick_instance;
  wire                          load_end_valid;
  wire [    CM_DRBG_INST_W-1:0] load_end_instance;
  wire                          load_end_double;
  wire                          load_busy;
  wire                          take_u;
  wire                          sh_u_valid;
  wire [    CM_DRBG_INST_W-1:0] sh_u_instance;
  wire [    CM_DSEQ_KIND_W-1:0] sh_u_kind;
  wire [     CM_DRBG_TAG_W-1:0] sh_u_tag;
  wire [     CM_DRBG_KEY_W-1:0] sh_u_key;
  wire [                BW-1:0] sh_u_v;
  wire [    CM_DRBG_SEED_W-1:0] sh_u_data;
  wire                          take_o;
  wire                          sh_o_valid;
  wire [    CM_DRBG_INST_W-1:0] sh_o_instance;
  wire [    CM_DSEQ_KIND_W-1:0] sh_o_kind;
  wire [     CM_DRBG_TAG_W-1:0] sh_o_tag;
  wire [   CM_DRBG_COUNT_W-1:0] sh_o_count;
  wire [  CM_DRBG_STATUS_W-1:0] sh_o_status;
  wire [     CM_DRBG_KEY_W-1:0] sh_o_key;
  wire [                BW-1:0] sh_o_v;
  wire [    CM_DRBG_SEED_W-1:0] sh_o_data;

  // ISSUE
  wire                          issue_valid;
  wire [    CM_DRBG_INST_W-1:0] issue_instance;
  wire                          issue_busy;
  wire                          credit_back;
  wire [    CM_DRBG_INST_W-1:0] in_instance;
  wire                          in_lane;
  wire [    CM_DSEQ_ITEM_W-1:0] in_item;
  wire [                   1:0] in_index;
  wire                          in_last;
  wire [     CM_DRBG_TAG_W-1:0] in_tag;
  wire [  CM_DRBG_STATUS_W-1:0] in_status;
  wire [    CM_DSEQ_KIND_W-1:0] in_kind;
  wire [                BW-1:0] in_data;

  // COLLECTOR
  wire                          zero_valid;
  wire [    CM_DRBG_INST_W-1:0] zero_instance;
  wire                          col_valid;
  wire [    CM_DRBG_INST_W-1:0] col_instance;
  wire [   CM_DSEQ_PHASE_W-1:0] col_phase;
  wire [    CM_DSEQ_KIND_W-1:0] col_kind;
  wire                          col_ready;
  wire                          col_str_clear;
  wire                          col_count_one;
  wire                          col_count_inc;
  wire                          collect_busy;

  // PIPELINE OUTPUT FIELDS
  wire [    CM_DRBG_INST_W-1:0] out_instance = daes_dseq_meta[M_INST+:CM_DRBG_INST_W];
  wire                          out_lane = daes_dseq_meta[M_LANE];
  wire [    CM_DSEQ_ITEM_W-1:0] out_item = daes_dseq_meta[M_ITEM+:CM_DSEQ_ITEM_W];
  wire [                   1:0] out_index = daes_dseq_meta[M_INDEX+:2];
  wire                          out_last = daes_dseq_meta[M_LAST];
  wire [     CM_DRBG_TAG_W-1:0] out_tag = daes_dseq_meta[M_TAG+:CM_DRBG_TAG_W];
  wire [  CM_DRBG_STATUS_W-1:0] out_status = daes_dseq_meta[M_STATUS+:CM_DRBG_STATUS_W];
  wire [    CM_DSEQ_KIND_W-1:0] out_kind = daes_dseq_meta[M_KIND+:CM_DSEQ_KIND_W];
  wire [                BW-1:0] out_data = daes_dseq_meta[M_DATA+:BW];

  assign dseq_daes_meta = {
    in_data, in_kind, in_status, in_tag, in_last, in_index, in_item, in_lane, in_instance
  };

  cm_dseq_start u_start (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flr_req                 (flr_req),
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
      .dcmd_interval           (dcmd_interval),
      .dseq_dseed_req_valid    (dseq_dseed_req_valid),
      .dseq_dseed_req_instance (dseq_dseed_req_instance),
      .start_ok                (start_ok),
      .istate_flat             (dseq_inst_state),
      .count_rd_instance       (count_rd_instance),
      .count_rd                (count_rd),
      .pick_valid              (pick_valid),
      .pick_instance           (pick_instance),
      .dec_valid               (dec_valid),
      .dec_instance            (dec_instance),
      .dec_phase               (dec_phase),
      .dec_kind                (dec_kind),
      .dec_status              (dec_status),
      .dec_tag                 (dec_tag),
      .dec_count               (dec_count),
      .dec_str                 (dec_str),
      .dec_slot                (dec_slot),
      .dec_zero                (dec_zero),
      .busy                    (start_busy)
  );

  cm_dseq_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .flr_req           (flr_req),
      .pick_valid        (pick_valid),
      .pick_instance     (pick_instance),
      .dec_valid         (dec_valid),
      .dec_instance      (dec_instance),
      .dec_phase         (dec_phase),
      .dec_kind          (dec_kind),
      .dec_status        (dec_status),
      .dec_tag           (dec_tag),
      .dec_count         (dec_count),
      .dec_str           (dec_str),
      .dec_slot          (dec_slot),
      .dec_zero          (dec_zero),
      .seed_valid        (dseed_dseq_done_valid),
      .seed_instance     (dseed_dseq_done_instance),
      .seed_ok           (dseed_dseq_done_ok),
      .seed_buf          (dseed_dseq_done_buf),
      .load_pick_valid   (load_pick_valid),
      .load_pick_instance(load_pick_instance),
      .load_end_valid    (load_end_valid),
      .load_end_instance (load_end_instance),
      .load_end_double   (load_end_double),
      .col_valid         (col_valid),
      .col_instance      (col_instance),
      .col_phase         (col_phase),
      .col_kind          (col_kind),
      .col_ready         (col_ready),
      .col_str_clear     (col_str_clear),
      .col_count_one     (col_count_one),
      .col_count_inc     (col_count_inc),
      .issue_valid       (issue_valid),
      .issue_instance    (issue_instance),
      .out_valid         (daes_dseq_valid),
      .out_instance      (out_instance),
      .zero_valid        (zero_valid),
      .zero_instance     (zero_instance),
      .count_rd_instance (count_rd_instance),
      .count_rd          (count_rd),
      .start_ok          (start_ok),
      .wait_u            (wait_u),
      .wait_o            (wait_o),
      .zero_pend         (zero_pend),
      .phase_idle        (phase_idle),
      .pipe_empty        (pipe_empty),
      .kind_flat         (kind_flat),
      .status_flat       (status_flat),
      .tag_flat          (tag_flat),
      .count_flat        (count_flat),
      .str_flat          (str_flat),
      .slot_flat         (slot_flat),
      .buf_flat          (buf_flat),
      .istate_flat       (dseq_inst_state),
      .flr_done          (dseq_flr_done)
  );

  cm_dseq_load u_load (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flr_req              (flr_req),
      .wait_u               (wait_u),
      .wait_o               (wait_o),
      .kind_flat            (kind_flat),
      .status_flat          (status_flat),
      .tag_flat             (tag_flat),
      .count_flat           (count_flat),
      .str_flat             (str_flat),
      .slot_flat            (slot_flat),
      .buf_flat             (buf_flat),
      .load_pick_valid      (load_pick_valid),
      .load_pick_instance   (load_pick_instance),
      .load_end_valid       (load_end_valid),
      .load_end_instance    (load_end_instance),
      .load_end_double      (load_end_double),
      .dseq_dstate_rd_valid (dseq_dstate_rd_valid),
      .dstate_dseq_rd_ready (dstate_dseq_rd_ready),
      .dseq_dstate_rd_row   (dseq_dstate_rd_row),
      .dstate_dseq_rd_valid (dstate_dseq_rd_valid),
      .dstate_dseq_rd_key   (dstate_dseq_rd_key),
      .dstate_dseq_rd_v     (dstate_dseq_rd_v),
      .dstate_dseq_rd_double(dstate_dseq_rd_double),
      .dseq_dcmd_str_valid  (dseq_dcmd_str_valid),
      .dseq_dcmd_str_slot   (dseq_dcmd_str_slot),
      .dseq_dcmd_str_beat   (dseq_dcmd_str_beat),
      .dcmd_dseq_str_data   (dcmd_dseq_str_data),
      .dseq_dseed_sel       (dseq_dseed_sel),
      .dseed_dseq_seed      (dseed_dseq_seed),
      .dseq_dseed_rel_valid (dseq_dseed_rel_valid),
      .dseq_dseed_rel_buf   (dseq_dseed_rel_buf),
      .dseq_err_valid       (dseq_err_valid),
      .dseq_err_instance    (dseq_err_instance),
      .take_u               (take_u),
      .sh_u_valid           (sh_u_valid),
      .sh_u_instance        (sh_u_instance),
      .sh_u_kind            (sh_u_kind),
      .sh_u_tag             (sh_u_tag),
      .sh_u_key             (sh_u_key),
      .sh_u_v               (sh_u_v),
      .sh_u_data            (sh_u_data),
      .take_o               (take_o),
      .sh_o_valid           (sh_o_valid),
      .sh_o_instance        (sh_o_instance),
      .sh_o_kind            (sh_o_kind),
      .sh_o_tag             (sh_o_tag),
      .sh_o_count           (sh_o_count),
      .sh_o_status          (sh_o_status),
      .sh_o_key             (sh_o_key),
      .sh_o_v               (sh_o_v),
      .sh_o_data            (sh_o_data),
      .busy                 (load_busy)
  );

  cm_dseq_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .flr_req         (flr_req),
      .take_u          (take_u),
      .sh_u_valid      (sh_u_valid),
      .sh_u_instance   (sh_u_instance),
      .sh_u_kind       (sh_u_kind),
      .sh_u_tag        (sh_u_tag),
      .sh_u_key        (sh_u_key),
      .sh_u_v          (sh_u_v),
      .sh_u_data       (sh_u_data),
      .take_o          (take_o),
      .sh_o_valid      (sh_o_valid),
      .sh_o_instance   (sh_o_instance),
      .sh_o_kind       (sh_o_kind),
      .sh_o_tag        (sh_o_tag),
      .sh_o_count      (sh_o_count),
      .sh_o_status     (sh_o_status),
      .sh_o_key        (sh_o_key),
      .sh_o_v          (sh_o_v),
      .sh_o_data       (sh_o_data),
      .dkat_dseq_valid (dkat_dseq_valid),
      .dseq_dkat_ready (dseq_dkat_ready),
      .dkat_dseq_key   (dkat_dseq_key),
      .dkat_dseq_block (dkat_dseq_block),
      .drsp_dseq_free  (drsp_dseq_free),
      .credit_back     (credit_back),
      .issue_valid_q   (dseq_daes_valid),
      .issue_key_q     (dseq_daes_key),
      .issue_block_q   (dseq_daes_block),
      .issue_instance_q(in_instance),
      .issue_lane_q    (in_lane),
      .issue_item_q    (in_item),
      .issue_index_q   (in_index),
      .issue_last_q    (in_last),
      .issue_tag_q     (in_tag),
      .issue_status_q  (in_status),
      .issue_kind_q    (in_kind),
      .issue_data_q    (in_data),
      .issue_valid     (issue_valid),
      .issue_instance  (issue_instance),
      .busy            (issue_busy)
  );

  cm_dseq_collect u_collect (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flr_req                (flr_req),
      .out_valid              (daes_dseq_valid),
      .out_block              (daes_dseq_block),
      .out_instance           (out_instance),
      .out_lane               (out_lane),
      .out_item               (out_item),
      .out_index              (out_index),
      .out_last               (out_last),
      .out_tag                (out_tag),
      .out_status             (out_status),
      .out_kind               (out_kind),
      .out_data               (out_data),
      .zero_pend              (zero_pend),
      .zero_valid             (zero_valid),
      .zero_instance          (zero_instance),
      .col_valid              (col_valid),
      .col_instance           (col_instance),
      .col_phase              (col_phase),
      .col_kind               (col_kind),
      .col_ready              (col_ready),
      .col_str_clear          (col_str_clear),
      .col_count_one          (col_count_one),
      .col_count_inc          (col_count_inc),
      .dseq_dstate_wr_valid   (dseq_dstate_wr_valid),
      .dseq_dstate_wr_row     (dseq_dstate_wr_row),
      .dseq_dstate_wr_key     (dseq_dstate_wr_key),
      .dseq_dstate_wr_v       (dseq_dstate_wr_v),
      .dseq_drsp_valid        (dseq_drsp_valid),
      .dseq_drsp_data         (dseq_drsp_data),
      .dseq_drsp_instance     (dseq_drsp_instance),
      .dseq_drsp_tag          (dseq_drsp_tag),
      .dseq_drsp_last         (dseq_drsp_last),
      .dseq_drsp_status       (dseq_drsp_status),
      .dseq_drsp_block        (dseq_drsp_block),
      .credit_back            (credit_back),
      .dseq_dcmd_done_valid   (dseq_dcmd_done_valid),
      .dseq_dcmd_done_instance(dseq_dcmd_done_instance),
      .dseq_dkat_valid        (dseq_dkat_valid),
      .dseq_dkat_block        (dseq_dkat_block),
      .busy                   (collect_busy)
  );

  // IDLE
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= (&phase_idle) && !(|zero_pend) && (&pipe_empty) && !start_busy && !load_busy &&
                !sh_u_valid && !sh_o_valid && !issue_busy && !collect_busy;
    end
  end

  assign dseq_idle = idle_q;

endmodule
