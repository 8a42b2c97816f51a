// Assertions on the DMA ring engine's handshakes, staging buffers and output queue.
module cm_dma_chk (
    input logic clk,
    input logic rst_n,

    input logic [32:0] ctl_flr_busy,
    input logic [32:0] dma_flr_done,

    input logic       dma_pool_req_valid,
    input logic       pool_dma_req_ready,
    input logic [5:0] dma_pool_req_func,

    input logic        dma_atc_lk_valid,
    input logic        atc_dma_lk_ready,
    input logic [ 1:0] dma_atc_lk_kind,
    input logic [ 5:0] dma_atc_lk_func,
    input logic [51:0] dma_atc_lk_page,
    input logic        atc_dma_an_valid,
    input logic        atc_dma_an_hit,
    input logic [ 7:0] atc_dma_an_seq,
    input logic [ 7:0] dma_atc_oldest,
    input logic        answer_valid_s2,
    input logic [ 1:0] answer_kind_s2,

    input logic       dma_msix_valid,
    input logic [5:0] dma_msix_func,

    input logic         dma_txa_valid,
    input logic         txa_dma_ready,
    input logic         dma_txa_sop,
    input logic         dma_txa_eop,
    input logic [127:0] dma_txa_data,

    input logic [32:0] ats_en,
    input logic [31:0] enabled,
    input logic [31:0] running,
    input logic [31:0] start,
    input logic [31:0] flr_q,
    input logic [31:0] bus_master_q,
    input logic        head_numbered,
    input logic [31:0] wb_pick,
    input logic [31:0] wb_done,
    input logic [31:0] wb_queued,
    input logic        wb_hold_q,
    input logic [ 4:0] wb_hold_ring_q,
    input logic [31:0] alloc,
    input logic [31:0] inflight,
    input logic [31:0] stage_discard,
    input logic [31:0] out_discard
);

  `include "cm_tlp.vh"

  // POOL REQUESTS
  a_pool_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_pool_req_valid && !pool_dma_req_ready |=> dma_pool_req_valid && $stable(
      dma_pool_req_func
  ))
  else $error("cm_dma: pool request dropped or changed while stalled");

  a_pool_req_func :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_pool_req_valid |-> dma_pool_req_func != 6'd0 && dma_pool_req_func <= 6'd32)
  else $error("cm_dma: pool request for function %0d", dma_pool_req_func);

  // LOOKUPS
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_atc_lk_valid && !atc_dma_lk_ready |=> dma_atc_lk_valid && $stable(
      dma_atc_lk_kind
  ) && $stable(
      dma_atc_lk_func
  ) && $stable(
      dma_atc_lk_page
  ))
  else $error("cm_dma: lookup dropped or changed while stalled");

  a_lk_kind :
  assert property (@(posedge clk) disable iff (!rst_n) dma_atc_lk_valid |-> dma_atc_lk_kind != 2'd3)
  else $error("cm_dma: lookup of kind 3");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) atc_dma_an_valid |-> answer_valid_s2)
  else $error("cm_dma: lookup answer without a request two cycles before");

  a_answer_given :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid_s2 |-> atc_dma_an_valid)
  else $error("cm_dma: lookup request not answered two cycles later");

  // WRITE NUMBERS
  // Numbers are given one per final hit and retire in the same order, and at
  // most two writes are staged, so no more than two are ever outstanding.
  logic [7:0] given_q;
  wire final_hit = answer_valid_s2 && answer_kind_s2 == 2'd1 && atc_dma_an_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q <= 8'd0;
    end else if (final_hit) begin
      given_q <= given_q + 8'd1;
    end
  end

  a_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n) final_hit |-> atc_dma_an_seq == given_q)
  else $error("cm_dma: write number %0d, expected %0d", atc_dma_an_seq, given_q);

  a_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(given_q - dma_atc_oldest) <= 8'd2)
  else $error("cm_dma: %0d numbers given, %0d retired", given_q, dma_atc_oldest);

  a_retire_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_atc_oldest == $past(dma_atc_oldest) || dma_atc_oldest == 8'($past(dma_atc_oldest) + 1))
  else $error("cm_dma: more than one number retired in a cycle");

  // MSI-X AND FLR
  a_msix_func :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_msix_valid |-> dma_msix_func != 6'd0 && dma_msix_func <= 6'd32)
  else $error("cm_dma: MSI-X request for function %0d", dma_msix_func);

  a_flr_done :
  assert property (@(posedge clk) disable iff (!rst_n) (dma_flr_done & ~ctl_flr_busy) == '0)
  else $error("cm_dma: FLR done without FLR");

  // RING RUN STATE
  // A ring starts running only from the check of an accepted enable, which
  // is made in the cycle start is set, and it stops no later than its enable
  // clears.
  genvar r;
  generate
    for (r = 0; r < 32; r++) begin : g_ring
      a_running_enabled :
      assert property (@(posedge clk) disable iff (!rst_n) running[r] |-> enabled[r])
      else $error("cm_dma: ring %0d (VF %0d) running with its enable clear", r, r + 1);

      a_running_start :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(running[r]) |-> $past(start[r]))
      else $error("cm_dma: ring %0d (VF %0d) started running with no enable check", r, r + 1);
    end
  endgenerate

  // TX PORT
  logic inside_q;
  logic [2:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      beats_q  <= 3'd0;
    end else if (dma_txa_valid && txa_dma_ready) begin
      inside_q <= !dma_txa_eop;
      beats_q  <= dma_txa_eop ? 3'd0 : beats_q + 3'd1;
    end
  end

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_txa_valid && !txa_dma_ready && inside_q |=> dma_txa_valid && $stable(
      dma_txa_sop
  ) && $stable(
      dma_txa_eop
  ) && $stable(
      dma_txa_data
  ))
  else $error("cm_dma: TX beat withdrawn or changed while stalled");

  a_tx_first_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_txa_valid && !txa_dma_ready && !inside_q |=> !dma_txa_valid || $stable(
      dma_txa_sop
  ) && $stable(
      dma_txa_eop
  ) && $stable(
      dma_txa_data
  ))
  else $error("cm_dma: first beat changed before it was taken");

  // DROPS ON THE PORT
  // The write on the port may no longer go: its ring is disabled, in FLR or
  // without bus mastering, or a ring write whose ring stopped or whose
  // translation state no longer matches (numbered with ATS off, or
  // untranslated with ATS on). The engine withdraws it in the cycle after
  // this holds, so the state of the cycle before is kept. While the
  // descriptor is offered it names the head of the queue.
  logic [32:0] ats_en_q;
  logic [31:0] enabled_q;
  logic [31:0] running_q;
  logic [31:0] flr_qq;
  logic [31:0] bus_master_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ats_en_q      <= '0;
      enabled_q     <= '0;
      running_q     <= '0;
      flr_qq        <= '0;
      bus_master_qq <= '0;
    end else begin
      ats_en_q      <= ats_en;
      enabled_q     <= enabled;
      running_q     <= running;
      flr_qq        <= flr_q;
      bus_master_qq <= bus_master_q;
    end
  end

  // WRITE-BACKS OF CANCELLED RINGS
  wire [31:0] cancelled = ~enabled | flr_q;

  a_wb_pick_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_pick & cancelled) == 32'd0)
  else $error("cm_dma: write-back queued for a ring disabled or in FLR (%h)", $sampled(wb_pick & cancelled));

  a_wb_done_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_done & ~wb_queued) == 32'd0)
  else $error("cm_dma: write-back end reported for a ring with none queued (%h)", $sampled(wb_done & ~wb_queued));

  a_wb_queued_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_queued & cancelled & $past(cancelled)) == 32'd0)
  else $error("cm_dma: write-back still counted as queued in FLR or disable (%h)", $sampled(wb_queued & cancelled));

  // A pick taken as the FLR is registered can still be held when the FLR is
  // reported done. That is allowed, because the held pick is already
  // cancelled (it never reaches the queue) and it is gone in the next cycle.
  a_wb_hold_flr_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_hold_q && dma_flr_done[wb_hold_ring_q+6'd1] |->
      cancelled[wb_hold_ring_q] && !wb_pick[wb_hold_ring_q] ##1 !wb_hold_q)
  else $error("cm_dma: VF %0d FLR done with a live write-back pick held", $sampled(wb_hold_ring_q) + 1);

  // DISCARDS OF AN FLR
  // An entry out when its ring's FLR starts is dropped by it. Its drop may
  // come after the FLR ends, but it must not count in the cleared
  // RING_DISCARDS. A drop counts a cycle after the event, so the FLR is
  // judged then. The ring's next entry ends the mark.
  logic [31:0] flr_entry_q;
  logic [31:0] discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_entry_q <= '0;
      discard_q   <= '0;
    end else begin
      flr_entry_q <= (flr_entry_q | (flr_q & inflight)) & ~alloc;
      discard_q   <= stage_discard | out_discard;
    end
  end

  a_flr_discard_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (discard_q & flr_entry_q & ~flr_q) == 32'd0)
  else $error("cm_dma: entry dropped by an FLR counted as a discard (%h)", $sampled(discard_q & flr_entry_q & ~flr_q));

  wire [5:0] port_func = dma_txa_data[CM_PD_FUNC_LO+:6];
  wire [4:0] port_ring = 5'(port_func - 6'd1);
  wire port_wb = dma_txa_data[CM_PD_LEN_LO+:10] == 10'd2;
  wire port_drop = !enabled_q[port_ring] || flr_qq[port_ring] || !bus_master_qq[port_ring] ||
      (!port_wb && (!running_q[port_ring] || (head_numbered != ats_en_q[port_func])));

  a_tx_first_offer :
  assert property (@(posedge clk) disable iff (!rst_n) dma_txa_valid && !inside_q |-> !port_drop)
  else $error("cm_dma: first beat of VF %0d offered while it may not go", $sampled(port_func));

  a_tx_withdraw_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_txa_valid && !txa_dma_ready && !inside_q ##1 !dma_txa_valid |-> port_drop)
  else $error("cm_dma: first beat of VF %0d withdrawn with no cause", $sampled(port_func));

endmodule

// Staging buffers: one entry per ring, grants and words only when expected.
module cm_dma_stage_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state0,
    input logic [2:0] state1,
    input logic [4:0] ring0,
    input logic [4:0] ring1,
    input logic [1:0] grant_count_q,
    input logic [1:0] fill_count_q,
    input logic       pool_dma_gnt_valid,
    input logic       pool_dma_word_valid,
    input logic       final_answer,
    input logic       final_busy_q
);

  a_one_entry_per_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      state0 != 3'd0 && state1 != 3'd0 |-> ring0 != ring1)
  else $error("cm_dma: two staged entries of ring %0d", ring0);

  a_grant_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pool_dma_gnt_valid |-> grant_count_q != 2'd0)
  else $error("cm_dma: pool grant with no request out");

  a_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pool_dma_word_valid |-> fill_count_q != 2'd0)
  else $error("cm_dma: pool word with no grant to fill");

  a_final_expected :
  assert property (@(posedge clk) disable iff (!rst_n) final_answer |-> final_busy_q)
  else $error("cm_dma: final answer with no final lookup out");

endmodule

// Output queue: bounded, and a full queue is never written. The record of
// TLPs on the TX arbiter holds what the arbiter's posted port can, and the
// arbiter reports each TLP as the record expects. The valid's own register
// follows the sender's state.
module cm_dma_out_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] count_q,
    input logic       stage_valid,
    input logic       wb_accept,
    input logic       pop,
    input logic       reserve,
    input logic       take,
    input logic [3:0] arb_used_q,
    input logic       arb_head_used,
    input logic       arb_head_lost,
    input logic       txa_dma_done,
    input logic       txa_dma_sent,
    input logic       active_q,
    input logic       withdraw_q,
    input logic       dma_txa_valid
);

  a_valid_register :
  assert property (@(posedge clk) disable iff (!rst_n) dma_txa_valid == (active_q && !withdraw_q))
  else $error("cm_dma: TX valid register differs from an active head not being withdrawn");

  a_arb_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> arb_used_q != 4'b1111 || txa_dma_done)
  else $error("cm_dma: a fifth TLP taken by the TX arbiter while four wait on it");

  a_arb_report :
  assert property (@(posedge clk) disable iff (!rst_n) txa_dma_done |-> arb_head_used)
  else $error("cm_dma: the TX arbiter reports a TLP the engine never handed it");

  a_arb_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      txa_dma_done && arb_head_used |-> txa_dma_sent == !arb_head_lost)
  else
    $error(
        "cm_dma: the TX arbiter reports a TLP %s",
        txa_dma_sent ? "sent after its ring lost bus mastering or entered FLR" :
            "withdrawn that could go"
    );

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + 3'(reserve) <= 3'd4)
  else $error("cm_dma: output queue holds %0d with %0d reserved", count_q, reserve);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_valid || wb_accept) && count_q == 3'd4 |-> pop)
  else $error("cm_dma: write into a full output queue");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(stage_valid && wb_accept))
  else $error("cm_dma: two output queue writes in one cycle");

endmodule

bind cm_dma cm_dma_chk u_cm_dma_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_flr_busy      (ctl_flr_busy),
    .dma_flr_done      (dma_flr_done),
    .dma_pool_req_valid(dma_pool_req_valid),
    .pool_dma_req_ready(pool_dma_req_ready),
    .dma_pool_req_func (dma_pool_req_func),
    .dma_atc_lk_valid  (dma_atc_lk_valid),
    .atc_dma_lk_ready  (atc_dma_lk_ready),
    .dma_atc_lk_kind   (dma_atc_lk_kind),
    .dma_atc_lk_func   (dma_atc_lk_func),
    .dma_atc_lk_page   (dma_atc_lk_page),
    .atc_dma_an_valid  (atc_dma_an_valid),
    .atc_dma_an_hit    (atc_dma_an_hit),
    .atc_dma_an_seq    (atc_dma_an_seq),
    .dma_atc_oldest    (dma_atc_oldest),
    .answer_valid_s2       (answer_valid_s2),
    .answer_kind_s2        (answer_kind_s2),
    .dma_msix_valid    (dma_msix_valid),
    .dma_msix_func     (dma_msix_func),
    .dma_txa_valid     (dma_txa_valid),
    .txa_dma_ready     (txa_dma_ready),
    .dma_txa_sop       (dma_txa_sop),
    .dma_txa_eop       (dma_txa_eop),
    .dma_txa_data      (dma_txa_data),
    .ats_en            (ats_en),
    .enabled           (enabled),
    .running           (running),
    .start             (start),
    .flr_q             (flr_q),
    .bus_master_q      (bus_master_q),
    .head_numbered     (u_out.numbered_q[u_out.rd_ptr_q]),
    .wb_pick           (wb_pick),
    .wb_done           (wb_done),
    .wb_queued         (wb_queued),
    .wb_hold_q         (wb_hold_q),
    .wb_hold_ring_q    (wb_hold_ring_q),
    .alloc             (alloc),
    .inflight          (inflight),
    .stage_discard     (stage_discard),
    .out_discard       (out_discard)
);

bind cm_dma_stage cm_dma_stage_chk u_cm_dma_stage_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .state0             (state_q[0]),
    .state1             (state_q[1]),
    .ring0              (ring_q[0]),
    .ring1              (ring_q[1]),
    .grant_count_q      (grant_count_q),
    .fill_count_q       (fill_count_q),
    .pool_dma_gnt_valid (pool_dma_gnt_valid),
    .pool_dma_word_valid(pool_dma_word_valid),
    .final_answer         (final_answer),
    .final_busy_q         (final_busy_q)
);

bind cm_dma_out cm_dma_out_chk u_cm_dma_out_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .count_q (count_q),
    .stage_valid (stage_valid),
    .wb_accept(wb_accept),
    .pop     (pop),
    .reserve (reserve),
    .take    (take),
    .arb_used_q(arb_used_q),
    .arb_head_used(arb_used_q[arb_rd_q]),
    .arb_head_lost(arb_lost_q[arb_rd_q]),
    .txa_dma_done(txa_dma_done),
    .txa_dma_sent(txa_dma_sent),
    .active_q(active_q),
    .withdraw_q(withdraw_q),
    .dma_txa_valid(dma_txa_valid)
);
