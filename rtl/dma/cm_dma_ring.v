// Per-ring run state: entry in flight, translation flags, write-back and threshold counts.
`include "cm_widths.vh"

module cm_dma_ring (
    input wire clk,
    input wire rst_n,

    // RING STATE
    input wire [                  `CM_DMA_RINGS-1:0] enabled,
    input wire [                  `CM_DMA_RINGS-1:0] running,
    input wire [                  `CM_DMA_RINGS-1:0] start,
    input wire [                  `CM_DMA_RINGS-1:0] shut,
    input wire [                  `CM_DMA_RINGS-1:0] full,
    input wire [                  `CM_DMA_RINGS-1:0] flr,
    input wire [                  `CM_DMA_RINGS-1:0] bus_master,
    input wire [                  `CM_DMA_RINGS-1:0] ats,
    input wire [                  `CM_DMA_RINGS-1:0] avail,
    // Only the entry index inside its page is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `CM_DMA_RINGS*`CM_RING_IDX_W-1:0] prod_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`CM_DMA_RINGS*`CM_RING_THRESH_W-1:0] thresh_flat,

    // ENTRY EVENTS
    input wire [`CM_DMA_RINGS-1:0] alloc,
    input wire [`CM_DMA_RINGS-1:0] entry_end,
    input wire [`CM_DMA_RINGS-1:0] take_data,

    // WRITE-BACK EVENTS
    input wire [`CM_DMA_RINGS-1:0] wb_pick,
    input wire [`CM_DMA_RINGS-1:0] wb_done,
    input wire [`CM_DMA_RINGS-1:0] wb_redo,       // dropped for bus mastering off
    input wire [`CM_DMA_RINGS-1:0] wb_redo_shut,
    input wire [`CM_DMA_RINGS-1:0] wb_redo_msg,

    // TRANSLATION EVENTS
    input wire [`CM_DMA_RINGS-1:0] probe_load,
    input wire [`CM_DMA_RINGS-1:0] probe_hit,
    input wire [`CM_DMA_RINGS-1:0] probe_miss,
    input wire [`CM_DMA_RINGS-1:0] prefetch_load,
    input wire [`CM_DMA_RINGS-1:0] fill,
    input wire [`CM_DMA_RINGS-1:0] clear,
    input wire [`CM_DMA_RINGS-1:0] final_miss,

    // REQUESTS
    output wire [`CM_DMA_RINGS-1:0] ready,
    output wire [`CM_DMA_RINGS-1:0] wb_due,
    output wire [`CM_DMA_RINGS-1:0] wb_msg0,
    output wire [`CM_DMA_RINGS-1:0] wb_msg1,
    output wire [`CM_DMA_RINGS-1:0] need_probe,
    output wire [`CM_DMA_RINGS-1:0] need_prefetch,
    output wire [`CM_DMA_RINGS-1:0] xlat_wait,
    output wire [`CM_DMA_RINGS-1:0] inflight,
    output wire [`CM_DMA_RINGS-1:0] wb_queued
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_dma.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_DMA_RINGS;
  localparam IW = CM_RING_IDX_W;
  localparam TW = CM_RING_THRESH_W;

  localparam SINCE_W = 4;
  localparam [SINCE_W-1:0] WB_AFTER = CM_WB_ENTRIES;
  localparam [CM_DMA_PAGE_LO-1:0] PAGE_LAST = {CM_DMA_PAGE_LO{1'b1}};
  localparam [CM_DMA_PAGE_LO-1:0] PAGE_HALF = {1'b0, {(CM_DMA_PAGE_LO - 1) {1'b1}}};

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_ring
      wire [CM_DMA_PAGE_LO-1:0] prod = prod_flat[g*IW+:CM_DMA_PAGE_LO];
      wire [TW-1:0] thresh = thresh_flat[g*TW+:TW];

      reg inflight_q;
      reg xlat_ok_q;  // current page has a translation
      reg probe_busy_q;
      reg probe_wait_q;
      reg probe_event_q;  // fill or clear seen while the probe was out
      reg prefetch_q;
      reg wb_queued_q;
      reg shutdown_pending_q;
      reg thresh_carry_q;
      reg [SINCE_W-1:0] since_wb_q;
      reg [TW-1:0] thresh_count_q;
      reg taken_q;  // threshold counts trail the take by a cycle for timing

      wire live = enabled[g] && running[g] && !flr[g];
      wire ats_live = live && bus_master[g] && ats[g];
      wire reset_run = start[g] || !enabled[g] || flr[g];
      wire crossing = take_data[g] && (prod == PAGE_LAST);
      wire half = take_data[g] && (prod == PAGE_HALF);
      wire event_now = fill[g] || clear[g];
      wire ready_base = live && bus_master[g] && !full[g] && avail[g] && (!ats[g] || xlat_ok_q);
      wire thresh_reached = (thresh != {TW{1'b0}}) && ((thresh_count_q >= thresh) || thresh_carry_q);
      wire thresh_step = taken_q && (thresh_count_q != {TW{1'b1}});

      // ENTRY IN FLIGHT
      // Cleared only by the end of the entry, never by FLR or enable, so a
      // dropped entry still draining cannot overlap a new one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inflight_q <= 1'b0;
        end else if (alloc[g]) begin
          inflight_q <= 1'b1;
        end else if (entry_end[g]) begin
          inflight_q <= 1'b0;
        end
      end

      // TRANSLATION
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xlat_ok_q     <= 1'b0;
          probe_busy_q  <= 1'b0;
          probe_wait_q  <= 1'b0;
          probe_event_q <= 1'b0;
          prefetch_q    <= 1'b0;
        end else begin
          if (!ats_live || start[g] || clear[g] || crossing || final_miss[g]) begin
            xlat_ok_q <= 1'b0;
          end else if (probe_hit[g] && !probe_event_q) begin
            xlat_ok_q <= 1'b1;
          end

          if (probe_load[g]) begin
            probe_busy_q <= 1'b1;
          end else if (probe_hit[g] || probe_miss[g]) begin
            probe_busy_q <= 1'b0;
          end

          if (probe_load[g]) begin
            probe_event_q <= 1'b0;
          end else if (probe_busy_q && event_now) begin
            probe_event_q <= 1'b1;
          end

          if (!ats_live || start[g] || event_now) begin
            probe_wait_q <= 1'b0;
          end else if (probe_miss[g] && !probe_event_q) begin
            probe_wait_q <= 1'b1;
          end

          if (!ats_live || start[g] || prefetch_load[g]) begin
            prefetch_q <= 1'b0;
          end else if (half) begin
            prefetch_q <= 1'b1;
          end
        end
      end

      // WRITE-BACK AND THRESHOLD COUNTS
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_queued_q <= 1'b0;
          shutdown_pending_q <= 1'b0;
          thresh_carry_q <= 1'b0;
          since_wb_q <= {SINCE_W{1'b0}};
          thresh_count_q <= {TW{1'b0}};
          taken_q <= 1'b0;
        end else begin
          taken_q <= take_data[g];

          if (wb_pick[g]) begin
            wb_queued_q <= 1'b1;
          end else if (wb_done[g] || flr[g] || !enabled[g]) begin
            wb_queued_q <= 1'b0;
          end

          if (reset_run) begin
            shutdown_pending_q <= 1'b0;
            thresh_carry_q <= 1'b0;
            since_wb_q <= {SINCE_W{1'b0}};
            thresh_count_q <= {TW{1'b0}};
          end else if (wb_pick[g]) begin
            shutdown_pending_q <= 1'b0;
            thresh_carry_q <= 1'b0;
            since_wb_q <= {{(SINCE_W - 1) {1'b0}}, take_data[g]};
            if (thresh_reached) begin
              thresh_count_q <= {{(TW - 1) {1'b0}}, taken_q};
            end else if (thresh_step) begin
              thresh_count_q <= thresh_count_q + 1'b1;
            end
          end else begin
            if (shut[g] || (wb_redo[g] && wb_redo_shut[g])) begin
              shutdown_pending_q <= 1'b1;
            end
            if (wb_redo[g] && wb_redo_msg[g]) begin
              thresh_carry_q <= 1'b1;
            end
            if (take_data[g]) begin
              since_wb_q <= since_wb_q + 1'b1;
            end else if (wb_redo[g] && since_wb_q == {SINCE_W{1'b0}}) begin
              since_wb_q <= {{(SINCE_W - 1) {1'b0}}, 1'b1};
            end
            if (thresh_step) begin
              thresh_count_q <= thresh_count_q + 1'b1;
            end
          end
        end
      end

      wire wb_normal = live && (since_wb_q != {SINCE_W{1'b0}}) && !inflight_q &&
                       ((since_wb_q >= WB_AFTER) || !ready_base);

      // PICK REQUESTS
      // Registered for timing. A ring's own events cannot make a registered
      // request wrong, because its producer moves only while it has an entry
      // out and the bit of a ring just picked is cleared at once. A
      // write-back waits for the entry out to end, so that it reports the
      // entry only once the TX arbiter has started it.
      reg ready_q;
      reg wb_due_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready_q  <= 1'b0;
          wb_due_q <= 1'b0;
        end else begin
          ready_q <= ready_base && !inflight_q && (since_wb_q < WB_AFTER) && !alloc[g];
          wb_due_q <= !wb_queued_q && bus_master[g] && enabled[g] && !flr[g] &&
                      (wb_normal || (shutdown_pending_q && !inflight_q)) && !wb_pick[g];
        end
      end

      assign ready[g]   = ready_q;
      assign wb_due[g]  = wb_due_q;
      assign wb_msg0[g] = thresh_reached;
      assign wb_msg1[g] = shutdown_pending_q;

      // LOOKUP REQUESTS
      // Registered to keep the ring state off the lookup pick. The bit of a
      // ring just loaded is cleared at once, so it is never picked twice.
      reg need_probe_q;
      reg need_prefetch_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          need_probe_q    <= 1'b0;
          need_prefetch_q <= 1'b0;
        end else begin
          need_probe_q    <= ats_live && !xlat_ok_q && !probe_busy_q && !probe_wait_q && !probe_load[g];
          need_prefetch_q <= ats_live && prefetch_q && !prefetch_load[g];
        end
      end

      assign need_probe[g] = need_probe_q;
      assign need_prefetch[g] = need_prefetch_q;
      assign xlat_wait[g] = enabled[g] && running[g] && ats[g] && !xlat_ok_q;
      assign inflight[g] = inflight_q;
      assign wb_queued[g] = wb_queued_q;
    end
  endgenerate

endmodule
