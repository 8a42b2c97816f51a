// Command intake: beat parsing, string store, descriptor slots, refusals and registers.
`include "cm_drbg_widths.vh"

module cm_dcmd (
    input wire clk,
    input wire rst_n,

    // COMMAND PORT
    input  wire                        cmd_valid,
    output wire                        cmd_ready,
    input  wire                        cmd_sop,
    input  wire                        cmd_eop,
    input  wire [`CM_DRBG_BLOCK_W-1:0] cmd_data,

    // REGISTER PORT
    input  wire                       reg_valid,
    output wire                       reg_ready,
    input  wire                       reg_write,
    input  wire [`CM_DRBG_REG_AW-1:0] reg_addr,
    input  wire [               31:0] reg_wdata,
    output wire                       reg_rvalid,
    output wire [               31:0] reg_rdata,

    // FLR
    input  wire [`CM_DRBG_NFUNC-1:0] flr_req,
    input  wire [`CM_DRBG_NFUNC-1:0] flr_done,
    output wire [`CM_DRBG_NFUNC-1:0] dcmd_flr_done,

    // SELF-TEST
    input  wire                        dkat_dcmd_valid,
    output wire                        dcmd_dkat_ready,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dkat_dcmd_data,
    input  wire                        dkat_dcmd_sop,
    input  wire                        dkat_dcmd_eop,
    input  wire                        dkat_busy,
    input  wire                        dkat_fail,
    output wire                        dcmd_kat_run,

    // SEQUENCER
    output wire [  `CM_DRBG_NINST-1:0] dcmd_dseq_pend,
    input  wire                        dseq_dcmd_start_valid,
    input  wire [ `CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance,
    output wire                        dcmd_dseq_desc_valid,
    output wire [   `CM_DRBG_OP_W-1:0] dcmd_dseq_desc_op,
    output wire [  `CM_DRBG_TAG_W-1:0] dcmd_dseq_desc_tag,
    output wire [`CM_DRBG_COUNT_W-1:0] dcmd_dseq_desc_count,
    output wire                        dcmd_dseq_desc_pr,
    output wire                        dcmd_dseq_desc_str,
    output wire [ `CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot,
    input  wire                        dseq_dcmd_done_valid,
    input  wire [ `CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance,
    input  wire                        dseq_dcmd_str_valid,
    input  wire [ `CM_DRBG_SLOT_W-1:0] dseq_dcmd_str_slot,
    input  wire [                 1:0] dseq_dcmd_str_beat,
    output wire [`CM_DRBG_BLOCK_W-1:0] dcmd_dseq_str_data,

    // REFUSALS
    output wire                         dcmd_drsp_valid,
    input  wire                         drsp_dcmd_ready,
    output wire [  `CM_DRBG_INST_W-1:0] dcmd_drsp_instance,
    output wire [   `CM_DRBG_TAG_W-1:0] dcmd_drsp_tag,
    output wire [`CM_DRBG_STATUS_W-1:0] dcmd_drsp_status,

    // SETTINGS AND IDLE
    output wire [    `CM_DRBG_CTR_W-1:0] dcmd_interval,
    output wire [`CM_DRBG_TIMEOUT_W-1:0] dcmd_seed_timeout,
    output wire                          dcmd_idle,
    input  wire                          engine_idle,

    // STATUS AND EVENTS FOR THE REGISTERS
    input wire [`CM_DRBG_NINST*`CM_DRBG_ISTATE_W-1:0] dseq_inst_state,
    input wire                                        drsp_stat_valid,
    input wire [               `CM_DRBG_STATUS_W-1:0] drsp_stat_status,
    input wire                                        drsp_stat_block,
    input wire                                        dseed_stat_used,
    input wire                                        dseed_stat_fail,
    input wire                                        dseed_stat_late,
    input wire                                        dstate_stat_single,
    input wire                                        dstate_stat_double
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REF_W = CM_DRBG_INST_W + CM_DRBG_TAG_W + CM_DRBG_STATUS_W;
  localparam [2:0] REF_DEPTH = CM_DRBG_REFUSALS;

  // PARSERS
  /* verilator lint_off UNUSEDSIGNAL */
  // Dropped test beats are not counted.
  wire kat_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  wire port_open;
  wire port_take;
  wire port_str_next;
  wire port_dropped;
  wire port_wr_valid;
  wire [7:0] port_wr_row;
  wire port_close_valid;
  wire [CM_DRBG_OP_W-1:0] port_close_op;
  wire [CM_DRBG_INST_W-1:0] port_close_inst;
  wire [CM_DRBG_TAG_W-1:0] port_close_tag;
  wire [CM_DRBG_COUNT_W-1:0] port_close_count;
  wire port_close_pr;
  wire port_close_str;
  wire port_close_bad;
  wire kat_take;
  wire kat_open;
  wire kat_str_next;
  wire kat_wr_valid;
  wire [7:0] kat_wr_row;
  wire kat_close_valid;
  wire [CM_DRBG_OP_W-1:0] kat_close_op;
  wire [CM_DRBG_INST_W-1:0] kat_close_inst;
  wire [CM_DRBG_TAG_W-1:0] kat_close_tag;
  wire [CM_DRBG_COUNT_W-1:0] kat_close_count;
  wire kat_close_pr;
  wire kat_close_str;
  wire kat_close_bad;

  // QUEUE
  wire refuse_valid;
  wire [CM_DRBG_STATUS_W-1:0] refuse_status;
  wire port_taken;
  wire [CM_DRBG_SLOT_W-1:0] port_stage_slot;
  wire [CM_DRBG_SLOT_W-1:0] kat_stage_slot;
  wire [2*CM_DRBG_NINST-1:0] held;
  wire held_none;
  wire kat_room;

  // REFUSAL QUEUE
  wire ref_full;
  wire ref_empty;
  wire [2:0] ref_count;

  // INTAKE GATES
  // Commands wait for the first self-test to end after reset.
  reg kat_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kat_seen_q <= 1'b0;
    end else if (dkat_busy) begin
      kat_seen_q <= 1'b1;
    end
  end

  // A command under check may still add a refusal, so three queued refusals
  // already count as full.
  wire ref_near_full = ref_full || (ref_count == REF_DEPTH - 3'd1 && port_close_valid);

  // Sequencer reads of the string store come first, and a string beat waits
  // behind them.
  assign cmd_ready = kat_seen_q && !dkat_busy && !ref_near_full &&
      !(port_str_next && dseq_dcmd_str_valid);
  assign dcmd_dkat_ready = dkat_busy && (kat_open || kat_room) &&
      !(kat_str_next && dseq_dcmd_str_valid);

  assign port_take = cmd_valid && cmd_ready;
  assign kat_take = dkat_dcmd_valid && dcmd_dkat_ready;

  cm_dcmd_parse #(
      .SELFTEST(0)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_take  (port_take),
      .beat_sop   (cmd_sop),
      .beat_eop   (cmd_eop),
      .beat_data  (cmd_data),
      .open       (port_open),
      .str_next   (port_str_next),
      .dropped    (port_dropped),
      .stage_slot (port_stage_slot),
      .wr_valid   (port_wr_valid),
      .wr_row     (port_wr_row),
      .close_valid(port_close_valid),
      .close_op   (port_close_op),
      .close_inst (port_close_inst),
      .close_tag  (port_close_tag),
      .close_count(port_close_count),
      .close_pr   (port_close_pr),
      .close_str  (port_close_str),
      .close_bad  (port_close_bad)
  );

  cm_dcmd_parse #(
      .SELFTEST(1)
  ) u_kat (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_take  (kat_take),
      .beat_sop   (dkat_dcmd_sop),
      .beat_eop   (dkat_dcmd_eop),
      .beat_data  (dkat_dcmd_data),
      .open       (kat_open),
      .str_next   (kat_str_next),
      .dropped    (kat_dropped),
      .stage_slot (kat_stage_slot),
      .wr_valid   (kat_wr_valid),
      .wr_row     (kat_wr_row),
      .close_valid(kat_close_valid),
      .close_op   (kat_close_op),
      .close_inst (kat_close_inst),
      .close_tag  (kat_close_tag),
      .close_count(kat_close_count),
      .close_pr   (kat_close_pr),
      .close_str  (kat_close_str),
      .close_bad  (kat_close_bad)
  );

  // STRING STORE
  // The two sources are never taken in one cycle, and a write never meets a
  // read because the beat is held back.
  wire [7:0] rd_row = {dseq_dcmd_str_slot, 1'b0} + {1'b0, dseq_dcmd_str_slot} +
      {6'd0, dseq_dcmd_str_beat};
  wire wr_valid = port_wr_valid || kat_wr_valid;
  wire [7:0] wr_row = kat_wr_valid ? kat_wr_row : port_wr_row;
  wire [CM_DRBG_BLOCK_W-1:0] wr_data = kat_wr_valid ? dkat_dcmd_data : cmd_data;

  cm_ram_sp #(
      .DEPTH(CM_DRBG_STR_ROWS),
      .WIDTH(CM_DRBG_BLOCK_W),
      .AW   (8)
  ) u_strings (
      .clk  (clk),
      .ce   (dseq_dcmd_str_valid || wr_valid),
      .we   (!dseq_dcmd_str_valid && wr_valid),
      .addr (dseq_dcmd_str_valid ? rd_row : wr_row),
      .wdata(wr_data),
      .rdata(dcmd_dseq_str_data)
  );

  // CHECKS AND SLOTS
  // Only one parser can close a command in a cycle, because their beats are
  // taken in different cycles.
  cm_dcmd_queue u_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flr_req                 (flr_req),
      .flr_done                (flr_done),
      .dkat_fail               (dkat_fail),
      .chk_valid               (port_close_valid || kat_close_valid),
      .chk_selftest            (kat_close_valid),
      .chk_op                  (kat_close_valid ? kat_close_op : port_close_op),
      .chk_inst                (kat_close_valid ? kat_close_inst : port_close_inst),
      .chk_tag                 (kat_close_valid ? kat_close_tag : port_close_tag),
      .chk_count               (kat_close_valid ? kat_close_count : port_close_count),
      .chk_pr                  (kat_close_valid ? kat_close_pr : port_close_pr),
      .chk_str                 (kat_close_valid ? kat_close_str : port_close_str),
      .chk_bad                 (kat_close_valid ? kat_close_bad : port_close_bad),
      .refuse_valid            (refuse_valid),
      .refuse_status           (refuse_status),
      .port_taken              (port_taken),
      .port_stage_slot         (port_stage_slot),
      .kat_stage_slot          (kat_stage_slot),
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
      .held                    (held),
      .held_none               (held_none),
      .kat_room                (kat_room),
      .dcmd_flr_done           (dcmd_flr_done)
  );

  // REFUSAL QUEUE
  cm_fifo #(
      .WIDTH(REF_W),
      .DEPTH(CM_DRBG_REFUSALS),
      .AW   (2)
  ) u_refusals (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (refuse_valid),
      .push_data({port_close_inst, port_close_tag, refuse_status}),
      .pop      (dcmd_drsp_valid && drsp_dcmd_ready),
      .pop_data ({dcmd_drsp_instance, dcmd_drsp_tag, dcmd_drsp_status}),
      .full     (ref_full),
      .empty    (ref_empty),
      .count    (ref_count)
  );

  assign dcmd_drsp_valid = !ref_empty;

  // IDLE
  // A port command whose last beat is taken now is checked in the next cycle,
  // when a self-test rerun started now would already run. It therefore
  // counts as held in the cycle its last beat is taken.
  wire port_closing = port_take && cmd_eop && (port_open || cmd_sop);

  assign dcmd_idle = held_none && ref_empty && !port_closing && !port_close_valid &&
      !kat_close_valid;

  // REGISTERS
  cm_dcmd_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_valid         (reg_valid),
      .reg_ready         (reg_ready),
      .reg_write         (reg_write),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_rvalid        (reg_rvalid),
      .reg_rdata         (reg_rdata),
      .dkat_busy         (dkat_busy),
      .dkat_fail         (dkat_fail),
      .engine_idle       (engine_idle),
      .dseq_inst_state   (dseq_inst_state),
      .held              (held),
      .cmd_taken         (port_taken),
      .beat_dropped      (port_dropped),
      .drsp_stat_valid   (drsp_stat_valid),
      .drsp_stat_status  (drsp_stat_status),
      .drsp_stat_block   (drsp_stat_block),
      .dseed_stat_used   (dseed_stat_used),
      .dseed_stat_fail   (dseed_stat_fail),
      .dseed_stat_late   (dseed_stat_late),
      .dstate_stat_single(dstate_stat_single),
      .dstate_stat_double(dstate_stat_double),
      .flr_done          (flr_done),
      .dcmd_interval     (dcmd_interval),
      .dcmd_seed_timeout (dcmd_seed_timeout),
      .dcmd_kat_run      (dcmd_kat_run)
  );

endmodule
