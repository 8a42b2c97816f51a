`include "cm_drbg_widths.vh"

module cm_dseq_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic [   `CM_DRBG_NFUNC-1:0] flr_req,
    input logic [   `CM_DRBG_NFUNC-1:0] dseq_flr_done,
    // pipeline input
    input logic                         dseq_daes_valid,
    input logic [   `CM_DRBG_KEY_W-1:0] dseq_daes_key,
    input logic [ `CM_DRBG_BLOCK_W-1:0] dseq_daes_block,
    input logic [  `CM_DRBG_INST_W-1:0] in_instance,
    input logic                         in_lane,
    input logic [  `CM_DSEQ_ITEM_W-1:0] in_item,
    input logic [                  1:0] in_index,
    input logic                         in_last,
    input logic [  `CM_DSEQ_KIND_W-1:0] in_kind,
    // pipeline output
    input logic                         daes_dseq_valid,
    input logic [ `CM_DRBG_BLOCK_W-1:0] daes_dseq_block,
    input logic [  `CM_DRBG_INST_W-1:0] out_instance,
    input logic [  `CM_DSEQ_ITEM_W-1:0] out_item,
    input logic [                  1:0] out_index,
    // lanes
    input logic                         take_u,
    input logic [  `CM_DRBG_INST_W-1:0] sh_u_instance,
    input logic [  `CM_DSEQ_KIND_W-1:0] sh_u_kind,
    input logic [   `CM_DRBG_KEY_W-1:0] sh_u_key,
    input logic [ `CM_DRBG_BLOCK_W-1:0] sh_u_v,
    input logic                         take_o,
    input logic [  `CM_DRBG_INST_W-1:0] sh_o_instance,
    input logic [  `CM_DSEQ_KIND_W-1:0] sh_o_kind,
    input logic [   `CM_DRBG_KEY_W-1:0] sh_o_key,
    input logic [ `CM_DRBG_BLOCK_W-1:0] sh_o_v,
    input logic [`CM_DSEQ_CREDIT_W-1:0] credit,
    input logic                         credit_back,
    // loader
    input logic                         load_end_valid,
    input logic                         load_end_double,
    input logic                         dseq_dstate_rd_valid,
    input logic                         dstate_dseq_rd_ready,
    input logic                         dstate_dseq_rd_valid,
    // descriptor and strings
    input logic                         dseq_dcmd_start_valid,
    input logic [  `CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance,
    input logic                         dcmd_dseq_desc_valid,
    input logic [  `CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot,
    // outputs
    input logic                         dseq_drsp_valid,
    input logic [  `CM_DRBG_INST_W-1:0] dseq_drsp_instance,
    input logic                         dseq_drsp_last,
    input logic [ `CM_DRBG_BLOCK_W-1:0] dseq_drsp_data,
    input logic                         dseq_drsp_block,
    input logic                         drsp_dseq_free,
    input logic                         dseq_dstate_wr_valid,
    input logic                         zero_valid,
    input logic                         dseq_dseed_req_valid,
    input logic [  `CM_DRBG_INST_W-1:0] dseq_dseed_req_instance,
    input logic                         dseq_dcmd_done_valid,
    input logic [  `CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance,
    input logic                         dseq_err_valid
);

  `include "cm_drbg_defs.vh"

  localparam int N = CM_DRBG_NINST;
  localparam int NF = CM_DRBG_NFUNC;

  wire [N-1:0] flr = {1'b0, flr_req};
  wire in_raw = in_item == CM_DSEQ_IT_RAW;
  wire in_status = in_item == CM_DSEQ_IT_STATUS;
  wire in_output = in_item == CM_DSEQ_IT_OUT || in_status;
  wire out_raw = out_item == CM_DSEQ_IT_RAW;

  // BOOKKEEPING
  int inpipe[N];  // blocks of the instance in the pipeline
  bit pipe_lane[N];  // lane of those blocks
  int fifo_used;  // pushes not yet freed
  int items;  // output items past the pipeline input, not yet pushed or dropped
  int open_rsp;  // instance whose response is open, or -1
  logic [CM_DRBG_BLOCK_W-1:0] last_block[2];
  logic [CM_DRBG_KEY_W-1:0] last_key[2];
  bit pass_open[2];  // a pass of the lane has issued a block
  bit pass_first[2];  // next block of the lane is the first of a pass
  logic [CM_DRBG_BLOCK_W-1:0] first_block[2];
  logic [CM_DRBG_KEY_W-1:0] first_key[2];
  int rd_age[$];
  int flr_gap[NF];  // cycles since flr_req fell

  // A pass taken into its lane issues from the next cycle, and its blocks
  // reach the pipeline input register a cycle after that.
  wire [1:0] take = {take_o, take_u};
  logic [1:0] take_q;
  logic [CM_DRBG_BLOCK_W-1:0] start_block[2];
  logic [CM_DRBG_KEY_W-1:0] start_key[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        inpipe[i] <= 0;
        pipe_lane[i] <= 0;
      end
      fifo_used <= 0;
      items <= 0;
      open_rsp <= -1;
      pass_open <= '{0, 0};
      pass_first <= '{0, 0};
      take_q <= '0;
      for (int f = 0; f < NF; f++) flr_gap[f] <= 1000;
    end else begin
      for (int i = 0; i < N; i++) begin
        inpipe[i] <= inpipe[i] + (dseq_daes_valid && in_instance == i) -
                     (daes_dseq_valid && out_instance == i);
        if (dseq_daes_valid && in_instance == i) pipe_lane[i] <= in_lane;
      end
      fifo_used <= fifo_used + dseq_drsp_valid - drsp_dseq_free;
      items <= items + (dseq_daes_valid && in_output) - dseq_drsp_valid - credit_back;
      if (dseq_drsp_valid) open_rsp <= dseq_drsp_last ? -1 : int'(dseq_drsp_instance);
      else if (open_rsp >= 0 && open_rsp < NF && flr_req[open_rsp]) open_rsp <= -1;
      take_q <= take;
      for (int l = 0; l < 2; l++) begin
        if (take[l]) begin
          start_block[l] <= (l == 0 ? sh_u_v : sh_o_v) + 1'b1;
          start_key[l]   <= l == 0 ? sh_u_key : sh_o_key;
        end
        if (take_q[l]) begin
          pass_open[l]   <= 0;
          pass_first[l]  <= 1;
          first_block[l] <= start_block[l];
          first_key[l]   <= start_key[l];
        end else if (dseq_daes_valid && !in_raw && !in_status && in_lane == l) begin
          pass_open[l]  <= 1;
          pass_first[l] <= 0;
          last_block[l] <= dseq_daes_block;
          last_key[l]   <= dseq_daes_key;
        end
      end
      for (int f = 0; f < NF; f++) flr_gap[f] <= flr_req[f] ? 0 : flr_gap[f] + 1;
    end
  end

  // PASSES
  // A pass of an instance starts only when none of its blocks is left in the
  // pipeline, so one instance never has two passes in flight.
  a_pass_u_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take_u |-> inpipe[sh_u_instance] == 0)
  else $error("pass of instance %0d loaded into lane U with blocks in the pipeline", sh_u_instance);

  a_pass_o_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take_o |-> inpipe[sh_o_instance] == 0)
  else $error("pass of instance %0d loaded into lane O with blocks in the pipeline", sh_o_instance);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && !in_raw && inpipe[in_instance] != 0 |-> pipe_lane[in_instance] == in_lane)
  else $error("instance %0d has blocks of both lanes in the pipeline", in_instance);

  a_kind_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && !in_raw |-> in_lane == in_kind[2])
  else $error("pass kind %0d issued in the wrong lane", in_kind);

  // COUNTER VALUES
  // Within a pass every block takes the next counter value under one key, and
  // a pass begins at the V it was loaded with plus one.
  a_pass_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && !in_raw && !in_status && pass_first[in_lane] |->
      dseq_daes_block == first_block[in_lane] && dseq_daes_key == first_key[in_lane])
  else $error("first block of a lane %0d pass not at the loaded V plus one", in_lane);

  a_pass_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && !in_raw && !in_status && pass_open[in_lane] && !pass_first[in_lane] |->
      dseq_daes_block == last_block[in_lane] + 1'b1 && dseq_daes_key == last_key[in_lane])
  else $error("lane %0d block not the next counter value under the pass key", in_lane);

  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && in_item == CM_DSEQ_IT_UPD && in_index != 2'd0 |->
      pass_open[in_lane] && !pass_first[in_lane])
  else $error("update block %0d without the blocks before it", in_index);

  // CREDITS AND RESPONSES
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CM_DRBG_FIFO_DEPTH)
  else $error("credit %0d above the FIFO depth", credit);

  a_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) dseq_daes_valid && in_output |-> $past(
      credit
  ) != 0)
  else $error("output item issued without a credit");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_drsp_valid |-> fifo_used < CM_DRBG_FIFO_DEPTH)
  else $error("response pushed with the FIFO full");

  a_credit_sum :
  // Every credit is held by the counter, an output item between issue and
  // the collector, or a FIFO entry not yet freed.
  assert property (@(posedge clk) disable iff (!rst_n)
      credit + fifo_used + items + (dseq_daes_valid && in_output) == CM_DRBG_FIFO_DEPTH)
  else
    $error("credits %0d, FIFO entries %0d and items %0d do not add up", credit, fifo_used, items);

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_drsp_valid && open_rsp >= 0 |-> dseq_drsp_instance == open_rsp)
  else $error("response beat of %0d inside the response of %0d", dseq_drsp_instance, open_rsp);

  // STATE WRITES
  a_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) dseq_dstate_wr_valid |-> $past(
      daes_dseq_valid && out_item == CM_DSEQ_IT_UPD && out_index == 2'd2
  ) || $past(
      zero_valid
  ))
  else $error("state write neither after a third update block nor a zero write");

  // The third update block of an instance in FLR writes nothing, so a zero
  // write may take that cycle.
  // KEY AND V STAY INSIDE
  // The only data the sequencer hands towards a port is a block just out of
  // the AES pipeline, or zero in a one-beat response.
  a_data_from_aes :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_drsp_valid |-> (dseq_drsp_block ? dseq_drsp_data == $past(daes_dseq_block) :
                           dseq_drsp_data == '0))
  else $error("response data of %0d neither an AES output nor zero", dseq_drsp_instance);

  a_zero_yields :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_valid |-> !(daes_dseq_valid && out_item == CM_DSEQ_IT_UPD && out_index == 2'd2 &&
                       !flr[out_instance]))
  else $error("zero write beside a pass write");

  // FLR
  for (genvar f = 0; f < NF; f++) begin : g_flr
    a_flr_no_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
        dseq_daes_valid && !in_raw && in_instance == f |-> !$past(
        flr_req[f]
    ))
    else $error("block of %0d issued during its FLR", f);

    a_flr_no_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        flr_req[f] |-> !(dseq_dcmd_start_valid && dseq_dcmd_start_instance == f) &&
        !(dseq_dseed_req_valid && dseq_dseed_req_instance == f) &&
        !(dseq_dcmd_done_valid && dseq_dcmd_done_instance == f) &&
        !(dseq_drsp_valid && dseq_drsp_instance == f))
    else $error("start, seed request, command end or response of %0d during its FLR", f);

    a_flr_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        dseq_flr_done[f] |-> flr_req[f] && inpipe[f] == 0)
    else $error("flr_done of %0d without FLR or with blocks in the pipeline", f);

    c_flr_pair :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(flr_req[f]) && flr_gap[f] < 8);
  end

  // DESCRIPTOR
  // The intake moves string slots between instances, so the slot says
  // nothing of the instance.
  a_desc_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dcmd_start_valid |=> dcmd_dseq_desc_valid)
  else $error("no descriptor after a start");

  // STATE READS
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dstate_rd_valid && !dstate_dseq_rd_ready |=> dseq_dstate_rd_valid)
  else $error("state read dropped before it was taken");

  // COVER
  c_lanes_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && !in_lane && !in_raw ##1 dseq_daes_valid && in_lane);
  c_credit_empty :
  cover property (@(posedge clk) disable iff (!rst_n) credit == 0);
  c_status_item :
  cover property (@(posedge clk) disable iff (!rst_n) dseq_daes_valid && in_status);
  c_raw :
  cover property (@(posedge clk) disable iff (!rst_n) dseq_daes_valid && in_raw);
  c_double :
  cover property (@(posedge clk) disable iff (!rst_n) dseq_err_valid);
  c_zero_write :
  cover property (@(posedge clk) disable iff (!rst_n) zero_valid);
  c_last_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dseq_daes_valid && in_item == CM_DSEQ_IT_OUT && in_last);
  c_load_double :
  cover property (@(posedge clk) disable iff (!rst_n) load_end_valid && load_end_double);
  c_read_wait :
  cover property (@(posedge clk) disable iff (!rst_n) dseq_dstate_rd_valid && !dstate_dseq_rd_ready);

endmodule

bind cm_dseq cm_dseq_chk u_cm_dseq_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flr_req                 (flr_req),
    .dseq_flr_done           (dseq_flr_done),
    .dseq_daes_valid         (dseq_daes_valid),
    .dseq_daes_key           (dseq_daes_key),
    .dseq_daes_block         (dseq_daes_block),
    .in_instance             (in_instance),
    .in_lane                 (in_lane),
    .in_item                 (in_item),
    .in_index                (in_index),
    .in_last                 (in_last),
    .in_kind                 (in_kind),
    .daes_dseq_valid         (daes_dseq_valid),
    .daes_dseq_block         (daes_dseq_block),
    .out_instance            (out_instance),
    .out_item                (out_item),
    .out_index               (out_index),
    .take_u                  (take_u),
    .sh_u_instance           (sh_u_instance),
    .sh_u_kind               (sh_u_kind),
    .sh_u_key                (sh_u_key),
    .sh_u_v                  (sh_u_v),
    .take_o                  (take_o),
    .sh_o_instance           (sh_o_instance),
    .sh_o_kind               (sh_o_kind),
    .sh_o_key                (sh_o_key),
    .sh_o_v                  (sh_o_v),
    .credit                  (u_issue.credit_q),
    .credit_back             (credit_back),
    .load_end_valid          (load_end_valid),
    .load_end_double         (load_end_double),
    .dseq_dstate_rd_valid    (dseq_dstate_rd_valid),
    .dstate_dseq_rd_ready    (dstate_dseq_rd_ready),
    .dstate_dseq_rd_valid    (dstate_dseq_rd_valid),
    .dseq_dcmd_start_valid   (dseq_dcmd_start_valid),
    .dseq_dcmd_start_instance(dseq_dcmd_start_instance),
    .dcmd_dseq_desc_valid    (dcmd_dseq_desc_valid),
    .dcmd_dseq_desc_slot     (dcmd_dseq_desc_slot),
    .dseq_drsp_valid         (dseq_drsp_valid),
    .dseq_drsp_instance      (dseq_drsp_instance),
    .dseq_drsp_last          (dseq_drsp_last),
    .dseq_drsp_data          (dseq_drsp_data),
    .dseq_drsp_block         (dseq_drsp_block),
    .drsp_dseq_free          (drsp_dseq_free),
    .dseq_dstate_wr_valid    (dseq_dstate_wr_valid),
    .zero_valid              (zero_valid),
    .dseq_dseed_req_valid    (dseq_dseed_req_valid),
    .dseq_dseed_req_instance (dseq_dseed_req_instance),
    .dseq_dcmd_done_valid    (dseq_dcmd_done_valid),
    .dseq_dcmd_done_instance (dseq_dcmd_done_instance),
    .dseq_err_valid          (dseq_err_valid)
);
