// Output queue of ring writes and write-backs, and the sender on the posted port.
`include "cm_widths.vh"

module cm_dma_out (
    input wire clk,
    input wire rst_n,

    // STAGED ENTRIES
    input  wire                      stage_valid,
    input  wire [`CM_DMA_RING_W-1:0] stage_ring,
    input  wire                      stage_buf,
    input  wire [`CM_DMA_LINE_W-1:0] stage_addr,
    input  wire [  `CM_DMA_AT_W-1:0] stage_at,
    input  wire                      stage_numbered,
    input  wire                      stage_killed,
    input  wire                      reserve,         // a final lookup will write one entry
    output wire                      stage_room,

    // WRITE-BACKS
    input  wire                         wb_valid,
    input  wire [   `CM_DMA_RING_W-1:0] wb_ring,
    input  wire [`CM_DMA_WB_ADDR_W-1:0] wb_addr,
    input  wire [   `CM_RING_IDX_W-1:0] wb_prod,
    input  wire [ `CM_DMA_STATUS_W-1:0] wb_status,
    input  wire                         wb_msg0,
    input  wire                         wb_msg1,
    output wire                         wb_accept,

    // RING STATE
    input wire [`CM_DMA_RINGS-1:0] kill_data,
    input wire [`CM_DMA_RINGS-1:0] ats_off,  // numbered writes drop, untranslated ones may go
    input wire [`CM_DMA_RINGS-1:0] kill_wb,
    input wire [`CM_DMA_RINGS-1:0] cancel_wb,  // write-back dropped with no redo
    input wire [`CM_DMA_RINGS-1:0] flr,
    input wire [`CM_DMA_RINGS-1:0] txa_kill,  // bus mastering off or FLR, as the arbiter sees them
    input wire [`CM_DMA_BUFS*`CM_DMA_ENTRY_W-1:0] buf_data,

    // TX ARBITER, POSTED
    output wire                  dma_txa_valid,
    input  wire                  txa_dma_ready,
    output wire                  dma_txa_sop,
    output wire                  dma_txa_eop,
    output reg  [`CM_BEAT_W-1:0] dma_txa_data,
    input  wire                  txa_dma_done,
    input  wire                  txa_dma_sent,

    // MSI-X
    output reg                  dma_msix_valid,
    output reg [`CM_FUNC_W-1:0] dma_msix_func,
    output reg                  dma_msix_vec,

    // EVENTS
    output wire [`CM_DMA_RING_W-1:0] send_ring,
    output wire                      release_valid,
    output wire                      release_buf,
    output reg  [ `CM_DMA_RINGS-1:0] take_data,
    output reg  [ `CM_DMA_RINGS-1:0] take_wb,
    output reg  [ `CM_DMA_RINGS-1:0] entry_end,
    output reg  [ `CM_DMA_RINGS-1:0] discard,
    output reg  [ `CM_DMA_RINGS-1:0] entry_dead,     // the ring's entry is dropped but still queued
    output reg  [ `CM_DMA_RINGS-1:0] wb_done,
    output reg  [ `CM_DMA_RINGS-1:0] wb_redo,
    output reg  [ `CM_DMA_RINGS-1:0] wb_redo_shut,
    output reg  [ `CM_DMA_RINGS-1:0] wb_redo_msg,
    output reg  [ `CM_DMA_RINGS-1:0] msg,
    output reg  [    `CM_WSEQ_W-1:0] oldest
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_dma.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_DMA_RINGS;
  localparam RW = CM_DMA_RING_W;

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam BEAT_CNT_W = 3;
  localparam ENTRY_BEATS = CM_DMA_ENTRY_W / CM_BEAT_W;
  localparam [BEAT_CNT_W-1:0] DATA_LAST = ENTRY_BEATS[BEAT_CNT_W-1:0];
  localparam [BEAT_CNT_W-1:0] WB_LAST = 3'd1;
  localparam [9:0] DATA_DW = CM_ENTRY_BYTES / 4;
  localparam [9:0] WB_DW = 10'd2;

  // QUEUE SLOTS
  reg [DEPTH-1:0] is_wb_q;
  reg [RW-1:0] ring_q[0:DEPTH-1];
  reg [DEPTH-1:0] buf_q;
  reg [CM_DMA_DW_ADDR_W-1:0] addr_q[0:DEPTH-1];
  reg [CM_DMA_AT_W-1:0] at_q[0:DEPTH-1];
  reg [DEPTH-1:0] numbered_q;
  reg [CM_RING_IDX_W-1:0] prod_q[0:DEPTH-1];
  reg [CM_DMA_STATUS_W-1:0] status_q[0:DEPTH-1];
  reg [DEPTH-1:0] msg0_q;
  reg [DEPTH-1:0] msg1_q;
  reg [DEPTH-1:0] killed_q;
  reg [DEPTH-1:0] cancel_q;
  reg [DEPTH-1:0] flr_seen_q;  // queued during an FLR of its function
  reg [NR-1:0] cancel_wb_q;
  reg [DEPTH-1:0] used_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] count_q;

  integer i;

  // SENDER
  // The head of the queue is sent in place and leaves when it is taken.
  reg active_q;
  reg [BEAT_CNT_W-1:0] beat_q;
  reg [RW-1:0] send_ring_q;  // ring of the oldest TLP on the arbiter, for the statistics sums
  reg send_wb_q;  // head fields that steer the payload beats
  reg send_buf_q;

  // ROOM
  // A stage write arrives one cycle after its decision, so it is counted while
  // in flight, and a write-back leaves room for the stage's next write.
  wire [COUNT_W:0] held = {1'b0, count_q} + {{COUNT_W{1'b0}}, reserve} + {{COUNT_W{1'b0}}, stage_valid};
  assign stage_room = (held < DEPTH);
  assign wb_accept  = wb_valid && !stage_valid && (held <= DEPTH - 2);

  // DROP CONDITIONS
  // A slot is dropped at the head, or marked while it waits behind it.
  wire [DEPTH-1:0] slot_kill;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_slot
      wire [RW-1:0] ring = ring_q[g];

      assign slot_kill[g] = is_wb_q[g] ? kill_wb[ring] :
                            (kill_data[ring] || (numbered_q[g] ? ats_off[ring] : !ats_off[ring]));
    end
  endgenerate

  // HEAD
  // A write whose first beat is offered but not yet taken is withdrawn, and
  // dropped like a queued one, in the cycle after a drop condition appears.
  // The withdrawal is registered, because the valid feeds the ready of every
  // posted producer through the merge. Once its first beat is taken a write
  // is sent whole.
  wire [PTR_W-1:0] head = rd_ptr_q;
  wire head_wb = is_wb_q[head];
  wire [RW-1:0] head_ring = ring_q[head];
  wire head_kill = killed_q[head] || slot_kill[head];
  wire head_valid = (count_q != {COUNT_W{1'b0}});
  reg withdraw_q;
  wire first_offered = active_q && (beat_q == {BEAT_CNT_W{1'b0}});
  wire start = !active_q && head_valid && !head_kill;
  wire drop = (!active_q && head_valid && head_kill) || withdraw_q;
  wire last_beat = send_wb_q ? (beat_q == WB_LAST) : (beat_q == DATA_LAST);
  wire beat_go = dma_txa_valid && txa_dma_ready;
  wire take = beat_go && last_beat;
  wire pop = drop || take;
  wire push = stage_valid || wb_accept;
  wire [CM_DMA_DW_ADDR_W-1:0] push_addr = stage_valid ?
      {stage_addr, {(CM_DMA_LINE_LO - CM_DMA_DW_LO) {1'b0}}} :
      {wb_addr, {(CM_DMA_WB_LO - CM_DMA_DW_LO) {1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
      killed_q <= {DEPTH{1'b0}};
      cancel_q <= {DEPTH{1'b0}};
      flr_seen_q <= {DEPTH{1'b0}};
      cancel_wb_q <= {NR{1'b0}};
      used_q   <= {DEPTH{1'b0}};
      is_wb_q  <= {DEPTH{1'b0}};
      buf_q    <= {DEPTH{1'b0}};
      numbered_q    <= {DEPTH{1'b0}};
      msg0_q   <= {DEPTH{1'b0}};
      msg1_q   <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        ring_q[i]   <= {RW{1'b0}};
        addr_q[i]   <= {CM_DMA_DW_ADDR_W{1'b0}};
        at_q[i]     <= CM_AT_UNTRANSLATED;
        prod_q[i]   <= {CM_RING_IDX_W{1'b0}};
        status_q[i] <= {CM_DMA_STATUS_W{1'b0}};
      end
    end else begin
      // drops of queued writes
      cancel_wb_q <= cancel_wb;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (used_q[i] && slot_kill[i]) begin
          killed_q[i] <= 1'b1;
        end
        if (used_q[i] && is_wb_q[i] && cancel_wb_q[ring_q[i]]) begin
          cancel_q[i] <= 1'b1;
        end
        if (used_q[i] && flr[ring_q[i]]) begin
          flr_seen_q[i] <= 1'b1;
        end
      end

      if (push) begin
        used_q[wr_ptr_q]     <= 1'b1;
        is_wb_q[wr_ptr_q]    <= !stage_valid;
        ring_q[wr_ptr_q]     <= stage_valid ? stage_ring : wb_ring;
        buf_q[wr_ptr_q]      <= stage_buf;
        addr_q[wr_ptr_q]     <= push_addr;
        at_q[wr_ptr_q]       <= stage_valid ? stage_at : CM_AT_UNTRANSLATED;
        numbered_q[wr_ptr_q] <= stage_valid && stage_numbered;
        prod_q[wr_ptr_q]     <= wb_prod;
        status_q[wr_ptr_q]   <= wb_status;
        msg0_q[wr_ptr_q]     <= !stage_valid && wb_msg0;
        msg1_q[wr_ptr_q]     <= !stage_valid && wb_msg1;
        killed_q[wr_ptr_q]   <= stage_valid && stage_killed;
        cancel_q[wr_ptr_q]   <= 1'b0;
        flr_seen_q[wr_ptr_q] <= 1'b0;
        wr_ptr_q             <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        used_q[head] <= 1'b0;
        rd_ptr_q     <= rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // SEND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_wb_q  <= 1'b0;
      send_buf_q <= 1'b0;
    end else if (start) begin
      send_wb_q  <= head_wb;
      send_buf_q <= buf_q[head];
    end
  end

  wire withdraw_next = first_offered && !withdraw_q && !beat_go && head_kill;
  wire active_next = start || (active_q && !withdraw_q && !(beat_go && last_beat));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdraw_q <= 1'b0;
    end else begin
      withdraw_q <= withdraw_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= {BEAT_CNT_W{1'b0}};
    end else begin
      active_q <= active_next;
      if (start) begin
        beat_q <= {BEAT_CNT_W{1'b0}};
      end else if (!withdraw_q && beat_go) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // The valid has a register of its own, kept low-true so that the register's
  // inverting output drives the port with no gate between. The sender's budget
  // on this net is a fifth of the period, and the clock tree takes most of it.
  reg valid_n_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_n_q <= 1'b1;
    end else begin
      valid_n_q <= !(active_next && !withdraw_next);
    end
  end

  // BEATS
  wire [CM_FUNC_W-1:0] head_func = cm_dma_func_of(head_ring);
  wire [1:0] payload_beat = beat_q[1:0] - 2'd1;

  always @(*) begin
    dma_txa_data = {CM_BEAT_W{1'b0}};
    if (dma_txa_sop) begin
      dma_txa_data[CM_PD_FUNC_LO+:CM_FUNC_W] = head_func;
      dma_txa_data[CM_PD_AT_LO+:CM_DMA_AT_W] = at_q[head];
      dma_txa_data[CM_PD_LEN_LO+:10] = send_wb_q ? WB_DW : DATA_DW;
      dma_txa_data[CM_PD_FBE_LO+:4] = 4'hF;
      dma_txa_data[CM_PD_LBE_LO+:4] = 4'hF;
      dma_txa_data[CM_PD_ADDR_LO+:64] = {addr_q[head], {CM_DMA_DW_LO{1'b0}}};
    end else if (send_wb_q) begin
      dma_txa_data[CM_DMA_WBP_PROD_LO+:CM_RING_IDX_W]     = prod_q[head];
      dma_txa_data[CM_DMA_WBP_STATUS_LO+:CM_DMA_STATUS_W] = status_q[head];
    end else begin
      dma_txa_data = buf_data[CM_DMA_ENTRY_W*send_buf_q+CM_BEAT_W*payload_beat+:CM_BEAT_W];
    end
  end

  assign send_ring     = send_ring_q;
  assign dma_txa_valid = !valid_n_q;
  assign dma_txa_sop   = (beat_q == {BEAT_CNT_W{1'b0}});
  assign dma_txa_eop   = last_beat;

  // ON THE ARBITER
  // A TLP whose last beat the arbiter has taken waits here until the arbiter
  // starts it on TX or withdraws it. The arbiter withdraws every TLP of a
  // ring whose bus mastering was off or which was in FLR in any cycle from
  // the one its first beat was taken, and it sees both through a register as
  // the engine does. The same rule marks the record lost here at once, and
  // the ring drops the TLP as it drops a write of its own. A TLP started on
  // TX counts as taken.
  localparam ARB_DEPTH = 4;  // TLPs the arbiter's posted port can hold whole
  localparam ARB_AW = 2;

  reg [ARB_DEPTH-1:0] arb_used_q;
  reg [ARB_DEPTH-1:0] arb_wb_q;
  reg [ARB_DEPTH-1:0] arb_msg0_q;
  reg [ARB_DEPTH-1:0] arb_msg1_q;
  reg [ARB_DEPTH-1:0] arb_cancel_q;
  reg [ARB_DEPTH-1:0] arb_lost_q;
  reg [RW-1:0] arb_ring_q[0:ARB_DEPTH-1];
  reg [ARB_AW-1:0] arb_wr_q;
  reg [ARB_AW-1:0] arb_rd_q;
  reg send_lost_q;

  wire head_cancel = cancel_q[head] || cancel_wb_q[head_ring];
  wire send_lost = ((beat_q != {BEAT_CNT_W{1'b0}}) && send_lost_q) || txa_kill[head_ring];
  wire [ARB_AW-1:0] arb_head = arb_rd_q;
  wire [RW-1:0] arb_head_ring = arb_ring_q[arb_head];
  wire arb_sent = txa_dma_done && txa_dma_sent;
  reg [ARB_DEPTH-1:0] arb_lose;
  reg [ARB_DEPTH-1:0] arb_cancel;  // as head_cancel
  integer a;

  always @(*) begin
    for (a = 0; a < ARB_DEPTH; a = a + 1) begin
      arb_cancel[a] = arb_cancel_q[a] || cancel_wb_q[arb_ring_q[a]];
      arb_lose[a] = arb_used_q[a] && !arb_lost_q[a] && txa_kill[arb_ring_q[a]] &&
          !(txa_dma_done && (arb_head == a[ARB_AW-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_lost_q  <= 1'b0;
      arb_used_q   <= {ARB_DEPTH{1'b0}};
      arb_wb_q     <= {ARB_DEPTH{1'b0}};
      arb_msg0_q   <= {ARB_DEPTH{1'b0}};
      arb_msg1_q   <= {ARB_DEPTH{1'b0}};
      arb_cancel_q <= {ARB_DEPTH{1'b0}};
      arb_lost_q   <= {ARB_DEPTH{1'b0}};
      arb_wr_q     <= {ARB_AW{1'b0}};
      arb_rd_q     <= {ARB_AW{1'b0}};
      send_ring_q  <= {RW{1'b0}};
      for (a = 0; a < ARB_DEPTH; a = a + 1) begin
        arb_ring_q[a] <= {RW{1'b0}};
      end
    end else begin
      if (active_q && (beat_go || beat_q != {BEAT_CNT_W{1'b0}})) begin
        send_lost_q <= send_lost;
      end
      arb_lost_q <= arb_lost_q | arb_lose;
      for (a = 0; a < ARB_DEPTH; a = a + 1) begin
        if (arb_used_q[a] && arb_wb_q[a] && cancel_wb_q[arb_ring_q[a]]) begin
          arb_cancel_q[a] <= 1'b1;
        end
      end
      // With all places used, a report and a take in one cycle name the
      // same place, so the take is written last.
      if (txa_dma_done) begin
        arb_used_q[arb_head] <= 1'b0;
        arb_rd_q             <= arb_rd_q + 1'b1;
      end
      if (take) begin
        arb_used_q[arb_wr_q]   <= 1'b1;
        arb_wb_q[arb_wr_q]     <= head_wb;
        arb_msg0_q[arb_wr_q]   <= msg0_q[head];
        arb_msg1_q[arb_wr_q]   <= msg1_q[head];
        arb_cancel_q[arb_wr_q] <= head_cancel;
        arb_lost_q[arb_wr_q]   <= send_lost;
        arb_ring_q[arb_wr_q]   <= head_ring;
        arb_wr_q               <= arb_wr_q + 1'b1;
      end
      send_ring_q <= arb_ring_q[arb_rd_q+{{(ARB_AW-1) {1'b0}}, txa_dma_done}];
    end
  end

  // EVENTS
  // The ring has already forgotten a cancelled write-back and may have queued
  // one for its next enable, so the old one must not end or repeat it. The
  // cancel is registered first for timing. A drop in its first cycle meets the
  // ring's own clear, so the late copy and the mark are enough. A ring has
  // one entry and one write-back out at a time, and a write-back is queued
  // only once its ring's entry has ended, so no two sources below name the
  // same event of one ring in a cycle.

  // A write queued while its function was in FLR is not counted as a discard,
  // because the FLR cleared the count and the drop may come after it ends.
  assign release_valid = pop && !head_wb;
  assign release_buf   = buf_q[head];

  always @(*) begin
    take_data    = {NR{1'b0}};
    take_wb      = {NR{1'b0}};
    entry_end    = {NR{1'b0}};
    discard      = {NR{1'b0}};
    wb_done      = {NR{1'b0}};
    wb_redo      = {NR{1'b0}};
    wb_redo_shut = {NR{1'b0}};
    wb_redo_msg  = {NR{1'b0}};

    // dropped at the head of the queue
    if (drop && !head_wb) begin
      discard[head_ring]   = !flr_seen_q[head];
      entry_end[head_ring] = 1'b1;
    end
    if (pop && head_wb && !head_cancel) begin
      wb_done[head_ring]      = drop;
      wb_redo[head_ring]      = drop;
      wb_redo_shut[head_ring] = drop && msg1_q[head];
      wb_redo_msg[head_ring]  = drop && msg0_q[head];
    end

    // taken already lost, or lost on the arbiter
    if (take && send_lost && !head_wb) begin
      discard[head_ring]   = !flr[head_ring];
      entry_end[head_ring] = 1'b1;
    end
    if (take && send_lost && head_wb && !head_cancel) begin
      wb_done[head_ring]      = 1'b1;
      wb_redo[head_ring]      = 1'b1;
      wb_redo_shut[head_ring] = msg1_q[head];
      wb_redo_msg[head_ring]  = msg0_q[head];
    end
    for (a = 0; a < ARB_DEPTH; a = a + 1) begin
      if (arb_lose[a] && !arb_wb_q[a]) begin
        discard[arb_ring_q[a]]   = !flr[arb_ring_q[a]];
        entry_end[arb_ring_q[a]] = 1'b1;
      end
      if (arb_lose[a] && arb_wb_q[a] && !arb_cancel[a]) begin
        wb_done[arb_ring_q[a]]      = 1'b1;
        wb_redo[arb_ring_q[a]]      = 1'b1;
        wb_redo_shut[arb_ring_q[a]] = arb_msg1_q[a];
        wb_redo_msg[arb_ring_q[a]]  = arb_msg0_q[a];
      end
    end

    // started on TX
    if (arb_sent && !arb_wb_q[arb_head]) begin
      take_data[arb_head_ring] = 1'b1;
      entry_end[arb_head_ring] = 1'b1;
    end
    if (arb_sent && arb_wb_q[arb_head]) begin
      take_wb[arb_head_ring] = 1'b1;
      wb_done[arb_head_ring] = !arb_cancel[arb_head];
    end
  end

  // DEAD ENTRIES
  // A killed write never starts, so unless it is the head being sent it only
  // waits to be dropped at the head. A ring has one entry out at a time, so
  // the bit covers all its data in the queue.
  integer s;

  always @(*) begin
    entry_dead = {NR{1'b0}};
    for (s = 0; s < DEPTH; s = s + 1) begin
      if (used_q[s] && !is_wb_q[s] && killed_q[s] && !(active_q && head == s[PTR_W-1:0])) begin
        entry_dead[ring_q[s]] = 1'b1;
      end
    end
  end

  // RETIRED WRITE NUMBERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest <= {CM_WSEQ_W{1'b0}};
    end else if (pop && numbered_q[head]) begin
      oldest <= oldest + 1'b1;
    end
  end

  // MSI-X REQUESTS
  // A write-back that carries both vectors sends vector 1 in the next cycle.
  // Write-backs are two beats long, so the arbiter starts no other one in
  // that cycle.
  reg  second_q;
  wire arb_msg0 = arb_msg0_q[arb_head];
  wire arb_msg1 = arb_msg1_q[arb_head];
  wire arb_wb_sent = arb_sent && arb_wb_q[arb_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_msix_valid <= 1'b0;
      dma_msix_func  <= {CM_FUNC_W{1'b0}};
      dma_msix_vec   <= 1'b0;
      second_q       <= 1'b0;
    end else begin
      second_q <= arb_wb_sent && arb_msg0 && arb_msg1;
      if (second_q) begin
        dma_msix_valid <= 1'b1;
        dma_msix_vec   <= CM_VEC_RING_ERR[0];
      end else begin
        dma_msix_valid <= arb_wb_sent && (arb_msg0 || arb_msg1);
        dma_msix_func  <= cm_dma_func_of(arb_head_ring);
        dma_msix_vec   <= arb_msg0 ? CM_VEC_THRESH[0] : CM_VEC_RING_ERR[0];
      end
    end
  end

  always @(*) begin
    msg = {NR{1'b0}};
    if (dma_msix_valid) begin
      msg[cm_dma_ring_of(dma_msix_func)] = 1'b1;
    end
  end

endmodule
