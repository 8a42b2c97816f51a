`include "cm_drbg_widths.vh"

module prove_drsp_whole (
    input wire                         clk,
    input wire                         rst_n,
    input wire [   `CM_DRBG_NFUNC-1:0] flr_req,
    input wire                         rsp_ready,
    input wire                         dseq_drsp_valid,
    input wire [ `CM_DRBG_BLOCK_W-1:0] dseq_drsp_data,      // bit 0 marks the followed entry
    input wire                         dseq_drsp_block,
    input wire [  `CM_DRBG_INST_W-1:0] dseq_drsp_instance,
    input wire [   `CM_DRBG_TAG_W-1:0] dseq_drsp_tag,
    input wire                         dseq_drsp_last,
    input wire [`CM_DRBG_STATUS_W-1:0] dseq_drsp_status,
    input wire                         dcmd_drsp_valid,
    input wire [  `CM_DRBG_INST_W-1:0] dcmd_drsp_instance,
    input wire [   `CM_DRBG_TAG_W-1:0] dcmd_drsp_tag,
    input wire [`CM_DRBG_STATUS_W-1:0] dcmd_drsp_status
);

  `include "cm_drbg_defs.vh"

  localparam NF = CM_DRBG_NFUNC;
  localparam IW = CM_DRBG_INST_W;
  localparam TW = CM_DRBG_TAG_W;
  localparam SW = CM_DRBG_STATUS_W;
  localparam [IW-1:0] KAT_INST = CM_DRBG_KAT_INST[IW-1:0];

  wire                       rsp_valid;
  wire [CM_DRBG_BLOCK_W-1:0] rsp_data;
  wire [             IW-1:0] rsp_instance;
  wire [             TW-1:0] rsp_tag;
  wire                       rsp_last;
  wire [             SW-1:0] rsp_status;
  wire                       drsp_dseq_free;
  wire                       drsp_dcmd_ready;
  wire                       drsp_dkat_valid;
  wire [CM_DRBG_BLOCK_W-1:0] drsp_dkat_data;
  wire                       drsp_dkat_last;
  wire [             SW-1:0] drsp_dkat_status;
  wire                       drsp_stat_valid;
  wire [             SW-1:0] drsp_stat_status;
  wire                       drsp_stat_block;
  wire [             NF-1:0] drsp_flr_done;
  wire                       drsp_idle;

  cm_drsp dut (
      .clk(clk),
      .rst_n(rst_n),
      .flr_req(flr_req),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_data(rsp_data),
      .rsp_instance(rsp_instance),
      .rsp_tag(rsp_tag),
      .rsp_last(rsp_last),
      .rsp_status(rsp_status),
      .dseq_drsp_valid(dseq_drsp_valid),
      .dseq_drsp_data(dseq_drsp_data),
      .dseq_drsp_block(dseq_drsp_block),
      .dseq_drsp_instance(dseq_drsp_instance),
      .dseq_drsp_tag(dseq_drsp_tag),
      .dseq_drsp_last(dseq_drsp_last),
      .dseq_drsp_status(dseq_drsp_status),
      .drsp_dseq_free(drsp_dseq_free),
      .dcmd_drsp_valid(dcmd_drsp_valid),
      .drsp_dcmd_ready(drsp_dcmd_ready),
      .dcmd_drsp_instance(dcmd_drsp_instance),
      .dcmd_drsp_tag(dcmd_drsp_tag),
      .dcmd_drsp_status(dcmd_drsp_status),
      .drsp_dkat_valid(drsp_dkat_valid),
      .drsp_dkat_data(drsp_dkat_data),
      .drsp_dkat_last(drsp_dkat_last),
      .drsp_dkat_status(drsp_dkat_status),
      .drsp_stat_valid(drsp_stat_valid),
      .drsp_stat_status(drsp_stat_status),
      .drsp_stat_block(drsp_stat_block),
      .drsp_flr_done(drsp_flr_done),
      .drsp_idle(drsp_idle)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  wire [(1<<IW)-1:0] flr_ext = {{((1 << IW) - NF) {1'b0}}, flr_req};
  wire               push = dseq_drsp_valid;
  wire               take = rsp_valid && rsp_ready;
  wire               refusal_take = dcmd_drsp_valid && drsp_dcmd_ready;

  // NEIGHBOUR STATE
  reg  [        5:0] outstanding_q;  // entries pushed and not yet freed
  reg                push_open_q;  // the last entry pushed was not a last one
  reg  [     IW-1:0] push_inst_q;
  reg  [     TW-1:0] push_tag_q;
  reg  [     NF-1:0] flr_q;
  reg  [     NF-1:0] flr_seen_done_q;
  reg                refusal_hold_q;
  reg  [     IW-1:0] refusal_inst_q;
  reg  [     TW-1:0] refusal_tag_q;
  reg  [     SW-1:0] refusal_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q    <= 6'd0;
      push_open_q      <= 1'b0;
      push_inst_q      <= {IW{1'b0}};
      push_tag_q       <= {TW{1'b0}};
      flr_q            <= {NF{1'b0}};
      flr_seen_done_q  <= {NF{1'b0}};
      refusal_hold_q   <= 1'b0;
      refusal_inst_q   <= {IW{1'b0}};
      refusal_tag_q    <= {TW{1'b0}};
      refusal_status_q <= {SW{1'b0}};
    end else begin
      outstanding_q <= outstanding_q + {5'd0, push} - {5'd0, drsp_dseq_free};

      if (push) begin
        push_open_q <= !dseq_drsp_last;
        push_inst_q <= dseq_drsp_instance;
        push_tag_q  <= dseq_drsp_tag;
      end else if (flr_ext[push_inst_q]) begin
        push_open_q <= 1'b0;
      end

      flr_q <= flr_req;
      flr_seen_done_q <= flr_req & (flr_seen_done_q | drsp_flr_done);

      refusal_hold_q   <= dcmd_drsp_valid && !drsp_dcmd_ready;
      refusal_inst_q   <= dcmd_drsp_instance;
      refusal_tag_q    <= dcmd_drsp_tag;
      refusal_status_q <= dcmd_drsp_status;
    end
  end

  // NEIGHBOUR RULES
  // The sequencer pushes only with a credit and never for an instance in
  // FLR. The entries of one response follow each other with the same
  // instance and tag, unless an FLR of the instance cuts the response short.
  // The host lowers an FLR request only after the unit reported it done.
  always @(*) begin
    if (started) begin
      assume (!(push && outstanding_q == 6'd32 && !drsp_dseq_free));
      assume ((flr_q & ~flr_req & ~flr_seen_done_q) == {NF{1'b0}});
      if (refusal_hold_q) begin
        assume (dcmd_drsp_valid && dcmd_drsp_instance == refusal_inst_q &&
                dcmd_drsp_tag == refusal_tag_q && dcmd_drsp_status == refusal_status_q);
      end
    end
    if (push) begin
      assume (!flr_ext[dseq_drsp_instance] && dseq_drsp_status != CM_DRBG_ST_ABORTED);
      assume (dseq_drsp_last || dseq_drsp_status == CM_DRBG_ST_OK);
      if (push_open_q && !flr_ext[push_inst_q]) begin
        assume (dseq_drsp_instance == push_inst_q && dseq_drsp_tag == push_tag_q);
      end
    end
  end

  // PORT STATE
  reg hold_q;  // a beat was offered and not taken
  reg [CM_DRBG_BLOCK_W-1:0] hold_data_q;
  reg [IW-1:0] hold_inst_q;
  reg [TW-1:0] hold_tag_q;
  reg hold_last_q;
  reg [SW-1:0] hold_status_q;
  reg port_open_q;  // a beat other than the last was taken
  reg [IW-1:0] port_inst_q;
  reg [TW-1:0] port_tag_q;
  reg [2:0] aborted_refusals_q;  // ABORTED refusals taken, not yet on the port

  wire refusal_aborted = refusal_take && dcmd_drsp_status == CM_DRBG_ST_ABORTED;
  wire boundary_aborted = take && !port_open_q && rsp_status == CM_DRBG_ST_ABORTED;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q             <= 1'b0;
      hold_data_q        <= {CM_DRBG_BLOCK_W{1'b0}};
      hold_inst_q        <= {IW{1'b0}};
      hold_tag_q         <= {TW{1'b0}};
      hold_last_q        <= 1'b0;
      hold_status_q      <= {SW{1'b0}};
      port_open_q        <= 1'b0;
      port_inst_q        <= {IW{1'b0}};
      port_tag_q         <= {TW{1'b0}};
      aborted_refusals_q <= 3'd0;
    end else begin
      hold_q        <= rsp_valid && !rsp_ready;
      hold_data_q   <= rsp_data;
      hold_inst_q   <= rsp_instance;
      hold_tag_q    <= rsp_tag;
      hold_last_q   <= rsp_last;
      hold_status_q <= rsp_status;

      if (take) begin
        port_open_q <= !rsp_last;
        port_inst_q <= rsp_instance;
        port_tag_q  <= rsp_tag;
      end

      aborted_refusals_q <= aborted_refusals_q + {2'd0, refusal_aborted} - {2'd0, boundary_aborted};
    end
  end

  // FOLLOWED ENTRY
  // Bit 0 of the data is set on one push only, so the entry can be told
  // apart at the port and on the self-test output.
  reg           follow_q;  // pushed, not yet freed
  reg           follow_used_q;
  reg           follow_shown_q;  // seen on the port or the self-test output
  reg           follow_cut_q;  // its instance entered FLR while it was queued
  reg  [   5:0] follow_ahead_q;
  reg  [IW-1:0] follow_inst_q;
  reg  [TW-1:0] follow_tag_q;
  reg           follow_last_q;
  reg  [SW-1:0] follow_status_q;

  wire          follow_push = push && dseq_drsp_data[0];
  wire [   5:0] follow_pos = follow_ahead_q - {5'd0, drsp_dseq_free};  // place in the queue
  wire          follow_popped = follow_q && follow_ahead_q == 6'd0 && drsp_dseq_free;
  wire          follow_held = follow_q && !follow_popped;
  wire          port_marked = take && rsp_data[0];
  wire          kat_marked = drsp_dkat_valid && drsp_dkat_data[0];

  always @(*) begin
    if (follow_push) begin
      assume (!follow_used_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q        <= 1'b0;
      follow_used_q   <= 1'b0;
      follow_shown_q  <= 1'b0;
      follow_cut_q    <= 1'b0;
      follow_ahead_q  <= 6'd0;
      follow_inst_q   <= {IW{1'b0}};
      follow_tag_q    <= {TW{1'b0}};
      follow_last_q   <= 1'b0;
      follow_status_q <= {SW{1'b0}};
    end else begin
      if (follow_push) begin
        follow_q        <= 1'b1;
        follow_used_q   <= 1'b1;
        follow_ahead_q  <= outstanding_q - {5'd0, drsp_dseq_free};
        follow_inst_q   <= dseq_drsp_instance;
        follow_tag_q    <= dseq_drsp_tag;
        follow_last_q   <= dseq_drsp_last;
        follow_status_q <= dseq_drsp_status;
      end else if (follow_popped) begin
        follow_q <= 1'b0;
      end else if (follow_q && drsp_dseq_free) begin
        follow_ahead_q <= follow_ahead_q - 6'd1;
      end

      if (port_marked || kat_marked) begin
        follow_shown_q <= 1'b1;
      end
      if (follow_held && flr_ext[follow_inst_q]) begin
        follow_cut_q <= 1'b1;
      end
    end
  end

  // An entry owed to the port that nothing discards
  wire follow_owed = follow_used_q && !follow_shown_q && !follow_cut_q && follow_inst_q != KAT_INST;

  // UNIT STATE
  // The FIFO slots, the output stage and the open response are tied to the
  // neighbour and port state above in every cycle, which makes the
  // properties inductive.
  localparam DEPTH = CM_DRBG_FIFO_DEPTH;
  localparam [SW-1:0] ST_OK = CM_DRBG_ST_OK;
  localparam [SW-1:0] ST_ABORTED = CM_DRBG_ST_ABORTED;

  wire [4:0] rd_ptr = dut.u_fifo.rd_ptr_q;
  wire [4:0] wr_ptr = dut.u_fifo.wr_ptr_q;
  wire [5:0] count = dut.u_fifo.count_q;
  wire [4:0] tail_ptr = wr_ptr - 5'd1;

  wire [TW+4:0] tail_fields = dut.u_fifo.fields_q[tail_ptr];
  wire [IW-1:0] tail_inst = dut.u_fifo.inst_q[tail_ptr];
  wire tail_discard = dut.u_fifo.discard_q[tail_ptr];
  wire [TW+4:0] head_fields = dut.u_fifo.fields_q[rd_ptr];
  wire [IW-1:0] head_inst = dut.u_fifo.inst_q[rd_ptr];
  wire head_discard = dut.u_fifo.discard_q[rd_ptr];

  wire [DEPTH-1:0] slot_bad;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_slot
      localparam [4:0] SLOT = g;
      localparam [4:0] NEXT = g + 1;
      wire [4:0] offset = SLOT - rd_ptr;
      wire live = {1'b0, offset} < count;
      wire next_live = {1'b0, offset} + 6'd1 < count;
      wire [TW-1:0] tag = dut.u_fifo.fields_q[g][TW+4:5];
      wire last = dut.u_fifo.fields_q[g][4];
      wire [SW-1:0] status = dut.u_fifo.fields_q[g][3:1];
      wire [IW-1:0] inst = dut.u_fifo.inst_q[g];
      wire discard = dut.u_fifo.discard_q[g];
      wire marked = dut.u_fifo.data_q[g][0];
      wire [TW-1:0] next_tag = dut.u_fifo.fields_q[NEXT][TW+4:5];
      wire [IW-1:0] next_inst = dut.u_fifo.inst_q[NEXT];
      wire next_discard = dut.u_fifo.discard_q[NEXT];
      wire followed = follow_held && offset == follow_pos[4:0];
      wire cut = discard || flr_ext[inst];

      assign slot_bad[g] = live && (
          status == ST_ABORTED || (!last && status != ST_OK) ||
          marked != followed ||
          (followed && (inst != follow_inst_q || tag != follow_tag_q ||
                        last != follow_last_q || status != follow_status_q ||
                        discard != follow_cut_q)) ||
          (next_live && !last && !cut &&
           (next_inst != inst || next_tag != tag || next_discard)));
    end
  endgenerate

  // Output stage, oldest beat first
  wire out_valid = dut.out_valid_q;
  wire skid_valid = dut.skid_valid_q;
  wire out_marked = out_valid && dut.out_data_q[0];
  wire skid_marked = skid_valid && dut.skid_data_q[0];

  function automatic beat_bad;
    input valid;
    input [CM_DRBG_BLOCK_W-1:0] data;
    input [IW-1:0] inst;
    input last;
    input [SW-1:0] status;
    input refusal;
    begin
      beat_bad = valid && (
          (!last && (status != ST_OK || refusal)) ||
          ((status == ST_ABORTED || refusal) && (!last || data != {CM_DRBG_BLOCK_W{1'b0}})) ||
          (status == ST_ABORTED && !refusal && !flr_ext[inst]));
    end
  endfunction

  function automatic follow_bad;
    input marked;
    input [IW-1:0] inst;
    input [TW-1:0] tag;
    input last;
    input [SW-1:0] status;
    begin
      follow_bad = marked && (!follow_used_q || follow_shown_q || follow_held || follow_cut_q ||
                              inst != follow_inst_q || tag != follow_tag_q ||
                              last != follow_last_q || status != follow_status_q);
    end
  endfunction

  wire [2:0] stage_aborted_refusals =
      {2'd0, out_valid && dut.out_refusal_q && dut.out_status_q == ST_ABORTED} +
      {2'd0, skid_valid && dut.skid_refusal_q && dut.skid_status_q == ST_ABORTED};

  // The open response is the one of the newest beat that entered the stage
  wire newest_open = skid_valid ? !dut.skid_last_q : out_valid ? !dut.out_last_q : port_open_q;
  wire [IW-1:0] newest_inst = skid_valid ? dut.skid_inst_q : out_valid ? dut.out_inst_q :
      port_inst_q;
  wire [TW-1:0] newest_tag = skid_valid ? dut.skid_tag_q : out_valid ? dut.out_tag_q : port_tag_q;
  wire open_cut = flr_ext[dut.open_inst_q];

  // Beats in the stage and the open response
  wire [12:0] stage_ok;
  assign stage_ok[0] = !beat_bad(
      out_valid, dut.out_data_q, dut.out_inst_q, dut.out_last_q, dut.out_status_q, dut.out_refusal_q
  );
  assign stage_ok[1] = !beat_bad(
      skid_valid,
      dut.skid_data_q,
      dut.skid_inst_q,
      dut.skid_last_q,
      dut.skid_status_q,
      dut.skid_refusal_q
  );
  assign stage_ok[2] = (!skid_valid || out_valid);
  assign stage_ok[3] = (!out_valid || !port_open_q ||
       (dut.out_inst_q == port_inst_q && dut.out_tag_q == port_tag_q));
  assign stage_ok[4] = (!skid_valid || dut.out_last_q ||
       (dut.skid_inst_q == dut.out_inst_q && dut.skid_tag_q == dut.out_tag_q));
  assign stage_ok[5] = !(out_valid && dut.out_refusal_q && port_open_q);
  assign stage_ok[6] = !(skid_valid && dut.skid_refusal_q && !dut.out_last_q);
  assign stage_ok[7] = aborted_refusals_q == stage_aborted_refusals;
  assign stage_ok[8] = dut.open_q == newest_open;
  assign stage_ok[9] = !dut.open_q ||
      (dut.open_inst_q == newest_inst && dut.open_tag_q == newest_tag);
  assign stage_ok[10] = (flr_seen_done_q & flr_req & ~drsp_flr_done) == {NF{1'b0}};
  assign stage_ok[11] = !(out_valid && dut.out_status_q == ST_ABORTED && !dut.out_refusal_q &&
                          !port_open_q);
  assign stage_ok[12] = !(skid_valid && dut.skid_status_q == ST_ABORTED && !dut.skid_refusal_q &&
                          dut.out_last_q);

  // Queue ends against the pushes and the open response
  wire [8:0] queue_ok;
  assign queue_ok[0] = outstanding_q <= 6'd32;
  assign queue_ok[1] = wr_ptr == rd_ptr + count[4:0];
  assign queue_ok[2] = outstanding_q == count + {5'd0, dut.free_q};
  assign queue_ok[3] = (count == 6'd0 || !push_open_q ||
       (tail_inst == push_inst_q && tail_fields[TW+4:5] == push_tag_q && !tail_fields[4] &&
        !tail_discard));
  assign queue_ok[4] = count == 6'd0 || push_open_q || tail_fields[4] || tail_discard ||
      flr_ext[tail_inst];
  assign queue_ok[5] = (!dut.open_q || dut.open_inst_q != KAT_INST);
  assign queue_ok[6] = (!dut.open_q || open_cut || count == 6'd0 ||
       (head_inst == dut.open_inst_q && head_fields[TW+4:5] == dut.open_tag_q && !head_discard));
  assign queue_ok[7] = (!dut.open_q || open_cut || count != 6'd0 ||
       (push_open_q && push_inst_q == dut.open_inst_q && push_tag_q == dut.open_tag_q));
  assign queue_ok[8] = !push_open_q || count != 6'd0 || flr_ext[push_inst_q] ||
      push_inst_q == KAT_INST ||
      (dut.open_q && dut.open_inst_q == push_inst_q && dut.open_tag_q == push_tag_q);

  // Where the followed entry is
  wire [10:0] follow_ok;
  assign follow_ok[0] = !follow_bad(
      out_marked, dut.out_inst_q, dut.out_tag_q, dut.out_last_q, dut.out_status_q
  );
  assign follow_ok[1] = !follow_bad(
      skid_marked, dut.skid_inst_q, dut.skid_tag_q, dut.skid_last_q, dut.skid_status_q
  );
  assign follow_ok[2] = !(out_marked && skid_marked);
  assign follow_ok[3] = (!(out_marked || skid_marked) || follow_inst_q != KAT_INST);
  assign follow_ok[4] = (!follow_q || (follow_used_q && follow_ahead_q < outstanding_q));
  assign follow_ok[5] = (!follow_shown_q || !follow_q) &&
      (follow_used_q || !(follow_shown_q || follow_cut_q));
  assign follow_ok[6] = (!follow_held || follow_pos < count);
  assign follow_ok[7] = (!dut.kat_valid_q || dut.free_q);
  assign follow_ok[8] = (!(dut.kat_valid_q && dut.kat_data_q[0]) ||
       (follow_popped && follow_inst_q == KAT_INST && !follow_shown_q &&
        dut.kat_last_q == follow_last_q && dut.kat_status_q == follow_status_q));
  assign follow_ok[9] = !follow_popped || follow_inst_q != KAT_INST ||
      (dut.kat_valid_q && dut.kat_data_q[0]);
  assign follow_ok[10] = (!follow_owed || follow_held || out_marked || skid_marked);

  always @(posedge clk) begin
    if (rst_n) begin
      drsp_inv_slots : assert (slot_bad == {DEPTH{1'b0}});
      drsp_inv_queue : assert (&queue_ok);
      drsp_inv_stage : assert (&stage_ok);
      drsp_inv_follow : assert (&follow_ok);
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      if (hold_q) begin
        drsp_hold :
        assert (rsp_valid && rsp_data == hold_data_q && rsp_instance == hold_inst_q &&
                rsp_tag == hold_tag_q && rsp_last == hold_last_q && rsp_status == hold_status_q);
      end
      if (rsp_valid && !rsp_last) begin
        drsp_ok_inside : assert (rsp_status == CM_DRBG_ST_OK);
      end
      if (take && port_open_q) begin
        drsp_whole : assert (rsp_instance == port_inst_q && rsp_tag == port_tag_q);
      end
      if (take && rsp_status == CM_DRBG_ST_ABORTED) begin
        drsp_abort :
        assert (rsp_last && rsp_data == {CM_DRBG_BLOCK_W{1'b0}} &&
                (port_open_q ? flr_ext[rsp_instance] : aborted_refusals_q != 3'd0));
      end
      if (port_marked) begin
        drsp_once_port :
        assert (follow_used_q && !follow_shown_q && !follow_cut_q && follow_inst_q != KAT_INST &&
                rsp_instance == follow_inst_q && rsp_tag == follow_tag_q &&
                rsp_last == follow_last_q && rsp_status == follow_status_q);
      end
      if (kat_marked) begin
        drsp_once_kat :
        assert (follow_popped && !follow_shown_q && follow_inst_q == KAT_INST &&
                drsp_dkat_last == follow_last_q && drsp_dkat_status == follow_status_q);
      end
      if (drsp_dseq_free) begin
        drsp_free : assert (outstanding_q != 6'd0);
      end
      if (drsp_idle) begin
        drsp_none_lost : assert (outstanding_q == {5'd0, drsp_dseq_free} && !follow_owed);
      end
    end
  end

endmodule
