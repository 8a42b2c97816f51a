// DMA ring engine: one ring per VF, 64-byte entries from the pools.
`include "cm_widths.vh"

module cm_dma (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    output reg                   dma_rb_hit,
    output reg  [          31:0] dma_rb_rdata,

    // SIDEBAND AND FUNCTION CONTROL
    // The PF has no ring, so bit 0 of the per-function inputs is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CM_NFUNC-1:0] bus_master_en,
    input  wire [`CM_NFUNC-1:0] ats_en,         // registered once at the top
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`CM_NFUNC-1:0] ctl_flr_busy,
    output wire [`CM_NFUNC-1:0] dma_flr_done,

    // POOL MANAGER
    output wire                  dma_pool_req_valid,
    input  wire                  pool_dma_req_ready,
    output wire [`CM_FUNC_W-1:0] dma_pool_req_func,
    input  wire                  pool_dma_gnt_valid,
    input  wire                  pool_dma_gnt_ok,
    input  wire                  pool_dma_word_valid,
    input  wire [`CM_WORD_W-1:0] pool_dma_word_data,
    input  wire                  pool_dma_word_bad,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CM_NFUNC-1:0] pool_dma_avail,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `CM_NFUNC-1:0] dma_pool_ring_on,

    // TRANSLATION CACHE
    output wire                         dma_atc_lk_valid,
    input  wire                         atc_dma_lk_ready,
    output wire [`CM_DMA_LK_KIND_W-1:0] dma_atc_lk_kind,
    output wire [       `CM_FUNC_W-1:0] dma_atc_lk_func,
    output wire [       `CM_PAGE_W-1:0] dma_atc_lk_page,
    // Answers follow their requests by exactly two cycles, and numbers retire
    // in queue order, so the answer valid and the number are left to the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         atc_dma_an_valid,
    input  wire                         atc_dma_an_hit,
    input  wire                         atc_dma_an_untr,
    input  wire [       `CM_PAGE_W-1:0] atc_dma_an_addr,
    input  wire [       `CM_WSEQ_W-1:0] atc_dma_an_seq,
    input  wire [        `CM_NFUNC-1:0] atc_dma_fill,
    input  wire [        `CM_NFUNC-1:0] atc_dma_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         atc_dma_stop_valid,
    input  wire [       `CM_FUNC_W-1:0] atc_dma_stop_func,
    input  wire [  `CM_DMA_CAUSE_W-1:0] atc_dma_stop_cause,
    input  wire [       `CM_PAGE_W-1:0] atc_dma_stop_page,
    output wire [        `CM_NFUNC-1:0] dma_atc_ring_on,
    output wire [       `CM_WSEQ_W-1:0] dma_atc_oldest,

    // MSI-X
    output wire                  dma_msix_valid,
    output wire [`CM_FUNC_W-1:0] dma_msix_func,
    output wire                  dma_msix_vec,

    // TX ARBITER, POSTED
    output wire                  dma_txa_valid,
    input  wire                  txa_dma_ready,
    output wire                  dma_txa_sop,
    output wire                  dma_txa_eop,
    output wire [`CM_BEAT_W-1:0] dma_txa_data,
    input  wire                  txa_dma_done,
    input  wire                  txa_dma_sent
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_regs.vh"
  `include "cm_tlp.vh"
  `include "cm_dma.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_DMA_RINGS;
  localparam RW = CM_DMA_RING_W;
  localparam IW = CM_RING_IDX_W;
  localparam PW = CM_DMA_RING_PAGE_W;
  localparam LK_KIND_W = CM_DMA_LK_KIND_W;

  localparam [LK_KIND_W-1:0] LK_PROBE = 2'd0;
  localparam [LK_KIND_W-1:0] LK_FINAL = 2'd1;
  localparam [LK_KIND_W-1:0] LK_PREFETCH = 2'd2;
  localparam [CM_RING_K_W-1:0] PAGE_K = CM_DMA_PAGE_LO;

  // SIDEBAND INPUTS
  reg [NR-1:0] bus_master_q;
  reg [NR-1:0] ats_q;
  reg [NR-1:0] flr_q;
  reg [NR-1:0] avail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_master_q    <= {NR{1'b0}};
      ats_q   <= {NR{1'b0}};
      flr_q   <= {NR{1'b0}};
      avail_q <= {NR{1'b0}};
    end else begin
      bus_master_q    <= bus_master_en[NR:1];
      ats_q   <= ats_en[NR:1];
      flr_q   <= ctl_flr_busy[NR:1];
      avail_q <= pool_dma_avail[NR:1];
    end
  end

  // RING REGISTERS
  wire read_hit;
  wire [31:0] read_data;
  wire [NR-1:0] enabled;
  wire [NR-1:0] running;
  wire [NR-1:0] start;
  wire [NR-1:0] shut;
  wire [NR-1:0] full;
  wire [NR*CM_DMA_LINE_W-1:0] base_flat;
  wire [NR*CM_RING_K_W-1:0] size_flat;
  wire [NR*IW-1:0] prod_flat;
  wire [NR*CM_DMA_WB_ADDR_W-1:0] wb_flat;
  wire [NR*CM_RING_THRESH_W-1:0] thresh_flat;
  wire [NR*CM_DMA_STATUS_W-1:0] status_flat;
  wire [NR-1:0] take_data;
  wire [NR-1:0] take_wb;
  wire [RW-1:0] send_ring;
  wire [NR-1:0] msg;
  wire [NR-1:0] stage_discard;
  wire [NR-1:0] out_discard;
  wire [NR-1:0] xlat_wait;

  wire [RW-1:0] stop_ring = cm_dma_ring_of(atc_dma_stop_func);
  wire stop_valid = atc_dma_stop_valid && (atc_dma_stop_func != {CM_FUNC_W{1'b0}}) && (atc_dma_stop_func <= NR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_rb_hit   <= 1'b0;
      dma_rb_rdata <= 32'd0;
    end else begin
      dma_rb_hit   <= read_hit;
      dma_rb_rdata <= (read_hit && !rb_write) ? read_data : 32'd0;
    end
  end

  cm_dma_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .rb_valid   (rb_valid),
      .rb_write   (rb_write),
      .rb_wdata   (rb_wdata),
      .rb_be      (rb_be),
      .rb_func    (rb_func),
      .rb_addr    (rb_addr),
      .read_hit   (read_hit),
      .read_data  (read_data),
      .flr        (flr_q),
      .take_data  (take_data),
      .take_wb    (take_wb),
      .send_ring  (send_ring),
      .msg        (msg),
      .discard    (stage_discard | out_discard),
      .stop_valid (stop_valid),
      .stop_ring  (stop_ring),
      .stop_cause (atc_dma_stop_cause),
      .stop_page  (atc_dma_stop_page),
      .xlat_wait  (xlat_wait),
      .enabled    (enabled),
      .running    (running),
      .start      (start),
      .shut       (shut),
      .full       (full),
      .base_flat  (base_flat),
      .size_flat  (size_flat),
      .prod_flat  (prod_flat),
      .wb_flat    (wb_flat),
      .thresh_flat(thresh_flat),
      .status_flat(status_flat)
  );

  // DROPS
  // A write-back of a ring that is disabled or in FLR is forgotten by the ring
  // at once and never asked for again, so the FLR does not wait for it to
  // reach the head behind other functions' writes.
  wire [NR-1:0] cancel_wb = ~enabled | flr_q;

  // Numbered writes follow the top-level ATS enable without a further stage,
  // so they are dropped in the cycle the translation cache sees the fall.
  // Writes staged untranslated are dropped while ATS is on.
  wire [NR-1:0] kill_wb = cancel_wb | ~bus_master_q;
  wire [NR-1:0] kill_data = kill_wb | ~running;
  wire [NR-1:0] ats_off = ~ats_en[NR:1];

  // The TX arbiter withdraws a ring's TLPs it holds when bus mastering is off
  // or in FLR, from the same registers as these.
  wire [NR-1:0] txa_kill = ~bus_master_q | flr_q;

  // RING RUN STATE
  wire [NR-1:0] alloc;
  wire [NR-1:0] pick_end;
  wire [NR-1:0] stage_end;
  wire [NR-1:0] out_end;
  wire [NR-1:0] wb_pick;
  wire [NR-1:0] wb_done;
  wire [NR-1:0] wb_redo;
  wire [NR-1:0] wb_redo_shut;
  wire [NR-1:0] wb_redo_msg;
  wire [NR-1:0] probe_load;
  reg  [NR-1:0] probe_hit;
  reg  [NR-1:0] probe_miss;
  wire [NR-1:0] prefetch_load;
  wire [NR-1:0] final_miss;
  wire [NR-1:0] ready;
  wire [NR-1:0] wb_due;
  wire [NR-1:0] wb_msg0;
  wire [NR-1:0] wb_msg1;
  wire [NR-1:0] need_probe;
  wire [NR-1:0] need_prefetch;
  wire [NR-1:0] inflight;
  wire [NR-1:0] entry_dead;
  wire [NR-1:0] wb_queued;
  wire [NR-1:0] ring_idle;

  cm_dma_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .enabled      (enabled),
      .running      (running),
      .start        (start),
      .shut         (shut),
      .full         (full),
      .flr          (flr_q),
      .bus_master   (bus_master_q),
      .ats          (ats_q),
      .avail        (avail_q),
      .prod_flat    (prod_flat),
      .thresh_flat  (thresh_flat),
      .alloc        (alloc),
      .entry_end    (pick_end | stage_end | out_end),
      .take_data    (take_data),
      .wb_pick      (wb_pick),
      .wb_done      (wb_done),
      .wb_redo      (wb_redo),
      .wb_redo_shut (wb_redo_shut),
      .wb_redo_msg  (wb_redo_msg),
      .probe_load   (probe_load),
      .probe_hit    (probe_hit),
      .probe_miss   (probe_miss),
      .prefetch_load(prefetch_load),
      .fill         (atc_dma_fill[NR:1]),
      .clear        (atc_dma_clear[NR:1]),
      .final_miss   (final_miss),
      .ready        (ready),
      .wb_due       (wb_due),
      .wb_msg0      (wb_msg0),
      .wb_msg1      (wb_msg1),
      .need_probe   (need_probe),
      .need_prefetch(need_prefetch),
      .xlat_wait    (xlat_wait),
      .inflight     (inflight),
      .wb_queued    (wb_queued)
  );

  // ENTRY SCHEDULER
  // The pick is registered before the staging buffer takes it. The ring is
  // marked in flight at the pick, and its producer cannot move until then.
  wire                     alloc_ready;
  wire                     sched_valid;
  wire [           NR-1:0] sched_grant;
  wire [           RW-1:0] sched_ring;
  reg                      pick_valid_q;
  reg  [           RW-1:0] pick_ring_q;
  wire                     pick_go = sched_valid && !pick_valid_q;
  wire                     pick_drop = pick_valid_q && kill_data[pick_ring_q];
  wire                     alloc_go = pick_valid_q && (alloc_ready || pick_drop);
  wire [CM_DMA_LINE_W-1:0] pick_base = base_flat[pick_ring_q*CM_DMA_LINE_W+:CM_DMA_LINE_W];
  wire [           IW-1:0] pick_prod = prod_flat[pick_ring_q*IW+:IW];

  cm_dma_pick #(
      .N (NR),
      .IW(RW)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ready),
      .take (pick_go),
      .valid(sched_valid),
      .grant(sched_grant),
      .index(sched_ring)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_ring_q  <= {RW{1'b0}};
    end else if (pick_go) begin
      pick_valid_q <= 1'b1;
      pick_ring_q  <= sched_ring;
    end else if (alloc_go) begin
      pick_valid_q <= 1'b0;
    end
  end

  assign alloc = pick_go ? sched_grant : {NR{1'b0}};
  assign pick_end = pick_drop ? cm_dma_ring_bit(pick_ring_q) : {NR{1'b0}};

  // STAGING
  wire                                  final_valid;
  wire [                        RW-1:0] final_ring;
  wire [                 CM_PAGE_W-1:0] final_page;
  wire                                  final_take;
  reg                                   final_answer;
  wire                                  queue_room;
  wire                                  final_reserve;
  wire                                  entry_valid;
  wire [                        RW-1:0] entry_ring;
  wire                                  entry_buf;
  wire [             CM_DMA_LINE_W-1:0] entry_addr;
  wire [               CM_DMA_AT_W-1:0] entry_at;
  wire                                  entry_numbered;
  wire                                  entry_killed;
  wire                                  release_valid;
  wire                                  release_buf;
  wire [CM_DMA_BUFS*CM_DMA_ENTRY_W-1:0] buf_data;

  cm_dma_stage u_stage (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (pick_valid_q && !pick_drop),
      .alloc_ring         (pick_ring_q),
      .alloc_iova         (pick_base | {{(CM_DMA_LINE_W - IW) {1'b0}}, pick_prod}),
      .alloc_ready        (alloc_ready),
      .dma_pool_req_valid (dma_pool_req_valid),
      .pool_dma_req_ready (pool_dma_req_ready),
      .dma_pool_req_func  (dma_pool_req_func),
      .pool_dma_gnt_valid (pool_dma_gnt_valid),
      .pool_dma_gnt_ok    (pool_dma_gnt_ok),
      .pool_dma_word_valid(pool_dma_word_valid),
      .pool_dma_word_data (pool_dma_word_data),
      .pool_dma_word_bad  (pool_dma_word_bad),
      .ats                (ats_q),
      .kill_data          (kill_data),
      .ats_off            (ats_off),
      .final_valid        (final_valid),
      .final_ring         (final_ring),
      .final_page         (final_page),
      .final_take         (final_take),
      .final_answer       (final_answer),
      .an_hit             (atc_dma_an_hit),
      .an_untr            (atc_dma_an_untr),
      .an_addr            (atc_dma_an_addr),
      .queue_room         (queue_room),
      .final_reserve      (final_reserve),
      .entry_valid        (entry_valid),
      .entry_ring         (entry_ring),
      .entry_buf          (entry_buf),
      .entry_addr         (entry_addr),
      .entry_at           (entry_at),
      .entry_numbered     (entry_numbered),
      .entry_killed       (entry_killed),
      .release_valid      (release_valid),
      .release_buf        (release_buf),
      .buf_data           (buf_data),
      .entry_end          (stage_end),
      .discard            (stage_discard),
      .final_miss         (final_miss)
  );

  // LOOKUP PORT
  // Final lookups go first so staged entries leave, then probes, then
  // prefetches. The request register holds until the cache takes it.
  reg                  lk_valid_q;
  reg  [LK_KIND_W-1:0] lk_kind_q;
  reg  [       RW-1:0] lk_ring_q;
  reg  [CM_PAGE_W-1:0] lk_page_q;
  wire                 probe_valid;
  wire [       RW-1:0] probe_ring;
  wire                 prefetch_valid;
  wire [       RW-1:0] prefetch_ring;
  wire                 lk_load = !lk_valid_q || atc_dma_lk_ready;
  wire                 probe_go = lk_load && !final_valid && probe_valid;
  reg                  prefetch_hold_q;
  reg  [       RW-1:0] prefetch_hold_ring_q;
  wire                 prefetch_pick_go = prefetch_valid && !prefetch_hold_q;
  wire                 prefetch_go = lk_load && !final_valid && !probe_valid && prefetch_hold_q;

  assign final_take = lk_load && final_valid;

  wire [NR-1:0] probe_grant;
  wire [NR-1:0] prefetch_grant;

  cm_dma_pick #(
      .N (NR),
      .IW(RW)
  ) u_probe_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (need_probe),
      .take (probe_go),
      .valid(probe_valid),
      .grant(probe_grant),
      .index(probe_ring)
  );

  cm_dma_pick #(
      .N (NR),
      .IW(RW)
  ) u_prefetch_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (need_prefetch),
      .take (prefetch_pick_go),
      .valid(prefetch_valid),
      .grant(prefetch_grant),
      .index(prefetch_ring)
  );

  assign probe_load = probe_go ? probe_grant : {NR{1'b0}};

  // A prefetch waits in a register of its own, so the page sum starts from a
  // flop and not from the pick.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_hold_q      <= 1'b0;
      prefetch_hold_ring_q <= {RW{1'b0}};
    end else if (prefetch_pick_go) begin
      prefetch_hold_q      <= 1'b1;
      prefetch_hold_ring_q <= prefetch_ring;
    end else if (prefetch_go) begin
      prefetch_hold_q <= 1'b0;
    end
  end

  assign prefetch_load = prefetch_pick_go ? prefetch_grant : {NR{1'b0}};

  // The ring base is aligned to the ring size, so index bits OR into it.
  wire [CM_PAGE_W-1:0] probe_base = base_flat[probe_ring*CM_DMA_LINE_W+CM_DMA_PAGE_LO+:CM_PAGE_W];
  wire [PW-1:0] probe_index = prod_flat[probe_ring*IW+CM_DMA_PAGE_LO+:PW];
  wire [CM_PAGE_W-1:0] prefetch_base = base_flat[prefetch_hold_ring_q*CM_DMA_LINE_W+CM_DMA_PAGE_LO+:CM_PAGE_W];
  wire [PW-1:0] prefetch_index = prod_flat[prefetch_hold_ring_q*IW+CM_DMA_PAGE_LO+:PW];
  wire [CM_RING_K_W-1:0] prefetch_size = size_flat[prefetch_hold_ring_q*CM_RING_K_W+:CM_RING_K_W];
  wire [PW-1:0] prefetch_mask = ~({PW{1'b1}} << (prefetch_size - PAGE_K));
  wire [PW-1:0] prefetch_next = (prefetch_index + 1'b1) & prefetch_mask;
  wire [CM_PAGE_W-1:0] probe_page = probe_base | {{(CM_PAGE_W - PW) {1'b0}}, probe_index};
  wire [CM_PAGE_W-1:0] prefetch_page = prefetch_base | {{(CM_PAGE_W - PW) {1'b0}}, prefetch_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_q <= 1'b0;
      lk_kind_q  <= LK_PROBE;
      lk_ring_q  <= {RW{1'b0}};
      lk_page_q  <= {CM_PAGE_W{1'b0}};
    end else if (lk_load) begin
      lk_valid_q <= final_valid || probe_valid || prefetch_hold_q;
      if (final_valid) begin
        lk_kind_q <= LK_FINAL;
        lk_ring_q <= final_ring;
        lk_page_q <= final_page;
      end else if (probe_valid) begin
        lk_kind_q <= LK_PROBE;
        lk_ring_q <= probe_ring;
        lk_page_q <= probe_page;
      end else begin
        lk_kind_q <= LK_PREFETCH;
        lk_ring_q <= prefetch_hold_ring_q;
        lk_page_q <= prefetch_page;
      end
    end
  end

  assign dma_atc_lk_valid = lk_valid_q;
  assign dma_atc_lk_kind  = lk_kind_q;
  assign dma_atc_lk_func  = cm_dma_func_of(lk_ring_q);
  assign dma_atc_lk_page  = lk_page_q;

  // ANSWERS
  // Every accepted request is answered exactly two cycles later.
  reg                 answer_valid_s1;
  reg [LK_KIND_W-1:0] answer_kind_s1;
  reg [       RW-1:0] answer_ring_s1;
  reg                 answer_valid_s2;
  reg [LK_KIND_W-1:0] answer_kind_s2;
  reg [       RW-1:0] answer_ring_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_s1 <= 1'b0;
      answer_kind_s1  <= LK_PROBE;
      answer_ring_s1  <= {RW{1'b0}};
      answer_valid_s2 <= 1'b0;
      answer_kind_s2  <= LK_PROBE;
      answer_ring_s2  <= {RW{1'b0}};
    end else begin
      answer_valid_s1 <= lk_valid_q && atc_dma_lk_ready;
      answer_kind_s1  <= lk_kind_q;
      answer_ring_s1  <= lk_ring_q;
      answer_valid_s2 <= answer_valid_s1;
      answer_kind_s2  <= answer_kind_s1;
      answer_ring_s2  <= answer_ring_s1;
    end
  end

  always @(*) begin
    probe_hit = {NR{1'b0}};
    probe_miss = {NR{1'b0}};
    final_answer = answer_valid_s2 && (answer_kind_s2 == LK_FINAL);
    if (answer_valid_s2 && answer_kind_s2 == LK_PROBE) begin
      probe_hit[answer_ring_s2]  = atc_dma_an_hit;
      probe_miss[answer_ring_s2] = !atc_dma_an_hit;
    end
  end

  // WRITE-BACK PICK
  // The pick is registered, and the ring's fields are read when the queue
  // takes it, one cycle later. A held pick is cancelled when its ring is
  // disabled or enters FLR, because the fields read later would be those of
  // the next enable.
  wire          wb_pick_valid;
  wire [RW-1:0] wb_pick_ring;
  wire          wb_accept;
  reg           wb_hold_q;
  reg  [RW-1:0] wb_hold_ring_q;
  wire          wb_pick_go = wb_pick_valid && !wb_hold_q;
  wire          wb_hold_cancel = wb_hold_q && cancel_wb[wb_hold_ring_q];

  /* verilator lint_off PINCONNECTEMPTY */
  // The queue takes the ring number only.
  cm_dma_pick #(
      .N (NR),
      .IW(RW)
  ) u_wb_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (wb_due),
      .take (wb_pick_go),
      .valid(wb_pick_valid),
      .grant(),
      .index(wb_pick_ring)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_hold_q      <= 1'b0;
      wb_hold_ring_q <= {RW{1'b0}};
    end else if (wb_pick_go) begin
      wb_hold_q      <= 1'b1;
      wb_hold_ring_q <= wb_pick_ring;
    end else if (wb_accept || wb_hold_cancel) begin
      wb_hold_q <= 1'b0;
    end
  end

  assign wb_pick = wb_accept ? cm_dma_ring_bit(wb_hold_ring_q) : {NR{1'b0}};

  // OUTPUT QUEUE AND SENDER
  cm_dma_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .stage_valid   (entry_valid),
      .stage_ring    (entry_ring),
      .stage_buf     (entry_buf),
      .stage_addr    (entry_addr),
      .stage_at      (entry_at),
      .stage_numbered(entry_numbered),
      .stage_killed  (entry_killed),
      .reserve       (final_reserve),
      .stage_room    (queue_room),
      .wb_valid      (wb_hold_q && !wb_hold_cancel),
      .wb_ring       (wb_hold_ring_q),
      .wb_addr       (wb_flat[wb_hold_ring_q*CM_DMA_WB_ADDR_W+:CM_DMA_WB_ADDR_W]),
      .wb_prod       (prod_flat[wb_hold_ring_q*IW+:IW]),
      .wb_status     (status_flat[wb_hold_ring_q*CM_DMA_STATUS_W+:CM_DMA_STATUS_W]),
      .wb_msg0       (wb_msg0[wb_hold_ring_q]),
      .wb_msg1       (wb_msg1[wb_hold_ring_q]),
      .wb_accept     (wb_accept),
      .kill_data     (kill_data),
      .ats_off       (ats_off),
      .kill_wb       (kill_wb),
      .cancel_wb     (cancel_wb),
      .flr           (flr_q),
      .txa_kill      (txa_kill),
      .buf_data      (buf_data),
      .dma_txa_valid (dma_txa_valid),
      .txa_dma_ready (txa_dma_ready),
      .dma_txa_sop   (dma_txa_sop),
      .dma_txa_eop   (dma_txa_eop),
      .dma_txa_data  (dma_txa_data),
      .txa_dma_done  (txa_dma_done),
      .txa_dma_sent  (txa_dma_sent),
      .dma_msix_valid(dma_msix_valid),
      .dma_msix_func (dma_msix_func),
      .dma_msix_vec  (dma_msix_vec),
      .send_ring     (send_ring),
      .release_valid (release_valid),
      .release_buf   (release_buf),
      .take_data     (take_data),
      .take_wb       (take_wb),
      .entry_end     (out_end),
      .discard       (out_discard),
      .entry_dead    (entry_dead),
      .wb_done       (wb_done),
      .wb_redo       (wb_redo),
      .wb_redo_shut  (wb_redo_shut),
      .wb_redo_msg   (wb_redo_msg),
      .msg           (msg),
      .oldest        (dma_atc_oldest)
  );

  // FUNCTION STATUS
  // FLR is only reported done with the registered busy bit also set, so an
  // entry scheduled in the cycle FLR arrives is already counted as work. A
  // dropped entry queued behind another function's write does not hold the
  // FLR, though the ring stays in flight until it leaves, so a ring enabled
  // again cannot stage a new entry over it.
  reg [NR:0] flr_done_q;
  reg [NR:0] pool_ring_on_q;
  reg [NR:0] atc_ring_on_q;

  assign ring_idle = (~inflight | entry_dead) & ~wb_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_done_q     <= {(NR + 1) {1'b0}};
      pool_ring_on_q <= {(NR + 1) {1'b0}};
      atc_ring_on_q  <= {(NR + 1) {1'b0}};
    end else begin
      flr_done_q     <= {flr_q & ctl_flr_busy[NR:1] & ring_idle, ctl_flr_busy[0]};
      pool_ring_on_q <= {enabled & running & ~full & ~flr_q, 1'b0};
      atc_ring_on_q  <= {enabled & running & ~flr_q, 1'b0};
    end
  end

  assign dma_flr_done     = flr_done_q & ctl_flr_busy;
  assign dma_pool_ring_on = pool_ring_on_q;
  assign dma_atc_ring_on  = atc_ring_on_q;

endmodule
