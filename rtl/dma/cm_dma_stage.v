// Two staging buffers: pool requests, grant words, double-error discard and the final lookup.
`include "cm_widths.vh"

module cm_dma_stage (
    input wire clk,
    input wire rst_n,

    // ALLOCATION
    input  wire                      alloc_valid,
    input  wire [`CM_DMA_RING_W-1:0] alloc_ring,
    input  wire [`CM_DMA_LINE_W-1:0] alloc_iova,
    output wire                      alloc_ready,

    // POOL MANAGER
    output wire                  dma_pool_req_valid,
    input  wire                  pool_dma_req_ready,
    output wire [`CM_FUNC_W-1:0] dma_pool_req_func,
    input  wire                  pool_dma_gnt_valid,
    input  wire                  pool_dma_gnt_ok,
    input  wire                  pool_dma_word_valid,
    input  wire [`CM_WORD_W-1:0] pool_dma_word_data,
    input  wire                  pool_dma_word_bad,

    // RING STATE
    input wire [`CM_DMA_RINGS-1:0] ats,
    input wire [`CM_DMA_RINGS-1:0] kill_data,
    input wire [`CM_DMA_RINGS-1:0] ats_off,

    // FINAL LOOKUP
    output wire                      final_valid,
    output wire [`CM_DMA_RING_W-1:0] final_ring,
    output wire [    `CM_PAGE_W-1:0] final_page,
    input  wire                      final_take,
    input  wire                      final_answer,
    input  wire                      an_hit,
    input  wire                      an_untr,
    input  wire [    `CM_PAGE_W-1:0] an_addr,

    // OUTPUT QUEUE
    input  wire                                    queue_room,
    output wire                                    final_reserve,
    output reg                                     entry_valid,
    output reg  [              `CM_DMA_RING_W-1:0] entry_ring,
    output reg                                     entry_buf,
    output reg  [              `CM_DMA_LINE_W-1:0] entry_addr,
    output reg  [                `CM_DMA_AT_W-1:0] entry_at,
    output reg                                     entry_numbered,
    output reg                                     entry_killed,
    input  wire                                    release_valid,
    input  wire                                    release_buf,
    output wire [`CM_DMA_BUFS*`CM_DMA_ENTRY_W-1:0] buf_data,

    // EVENTS
    output reg [`CM_DMA_RINGS-1:0] entry_end,
    output reg [`CM_DMA_RINGS-1:0] discard,
    output reg [`CM_DMA_RINGS-1:0] final_miss
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_dma.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NR = CM_DMA_RINGS;
  localparam RW = CM_DMA_RING_W;
  localparam NB = CM_DMA_BUFS;

  localparam STATE_W = 3;
  localparam COUNT_W = 2;
  localparam [CM_DMA_WORD_IDX_W-1:0] LAST_WORD = {CM_DMA_WORD_IDX_W{1'b1}};
  localparam [STATE_W-1:0] ST_FREE = 3'd0;
  localparam [STATE_W-1:0] ST_REQ = 3'd1;  // in the request register
  localparam [STATE_W-1:0] ST_GNT = 3'd2;  // waiting for the grant
  localparam [STATE_W-1:0] ST_FILL = 3'd3;
  localparam [STATE_W-1:0] ST_FULL = 3'd4;
  localparam [STATE_W-1:0] ST_LOOK = 3'd5;  // final lookup out
  localparam [STATE_W-1:0] ST_OUT = 3'd6;  // in the output queue or being sent

  reg [STATE_W-1:0] state_q[0:NB-1];
  reg [RW-1:0] ring_q[0:NB-1];
  reg [CM_DMA_LINE_W-1:0] iova_q[0:NB-1];
  reg [NB-1:0] killed_q;
  reg [NB-1:0] bad_q;
  reg [CM_DMA_ENTRY_W-1:0] data_q[0:NB-1];

  integer b;

  // REQUEST REGISTER AND GRANT ORDER
  // Grants and then words come back in request order, which is the order
  // the buffers were allocated in. Two-entry queues of buffer numbers keep it.
  reg req_valid_q;
  reg req_buf_q;
  reg [COUNT_W-1:0] grant_count_q;
  reg [NB-1:0] grant_order_q;
  reg [COUNT_W-1:0] fill_count_q;
  reg [NB-1:0] fill_order_q;
  reg [CM_DMA_WORD_IDX_W-1:0] word_index_q;
  reg final_busy_q;
  reg final_buf_q;

  // Count and order of a two-entry queue after a push and a pop
  function [COUNT_W+NB-1:0] order_next;
    input push;
    input pop;
    input value;
    input [COUNT_W-1:0] count;
    input [NB-1:0] order;
    begin
      if (push && pop) begin
        order_next = {count, (count == 2'd1) ? {1'b0, value} : {value, order[1]}};
      end else if (push) begin
        order_next = {
          count + 1'b1, (count == {COUNT_W{1'b0}}) ? {order[1], value} : {value, order[0]}
        };
      end else if (pop) begin
        order_next = {count - 1'b1, 1'b0, order[1]};
      end else begin
        order_next = {count, order};
      end
    end
  endfunction

  wire free0 = (state_q[0] == ST_FREE);
  wire free1 = (state_q[1] == ST_FREE);
  wire alloc_buf = !free0;
  wire alloc_go = alloc_valid && alloc_ready;
  wire req_accept = req_valid_q && pool_dma_req_ready;
  wire grant_buf = grant_order_q[0];
  wire fill_buf = fill_order_q[0];
  wire fill_last = pool_dma_word_valid && (word_index_q == LAST_WORD);

  assign alloc_ready        = !req_valid_q && (free0 || free1);
  assign dma_pool_req_valid = req_valid_q;
  assign dma_pool_req_func  = cm_dma_func_of(ring_q[req_buf_q]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q   <= 1'b0;
      req_buf_q     <= 1'b0;
      grant_count_q <= {COUNT_W{1'b0}};
      grant_order_q <= {NB{1'b0}};
      fill_count_q  <= {COUNT_W{1'b0}};
      fill_order_q  <= {NB{1'b0}};
      word_index_q  <= {CM_DMA_WORD_IDX_W{1'b0}};
    end else begin
      if (alloc_go) begin
        req_valid_q <= 1'b1;
        req_buf_q   <= alloc_buf;
      end else if (req_accept) begin
        req_valid_q <= 1'b0;
      end

      {grant_count_q, grant_order_q} <= order_next(
          req_accept, pool_dma_gnt_valid, req_buf_q, grant_count_q, grant_order_q
      );
      {fill_count_q, fill_order_q} <= order_next(
          pool_dma_gnt_valid && pool_dma_gnt_ok, fill_last, grant_buf, fill_count_q, fill_order_q
      );

      if (pool_dma_word_valid) begin
        word_index_q <= word_index_q + 1'b1;
      end
    end
  end

  // FULL BUFFER
  // One full buffer is handled per cycle, and none in a cycle that takes a
  // final answer, so the queue sees one write at a time.
  wire          full0 = (state_q[0] == ST_FULL);
  wire          full1 = (state_q[1] == ST_FULL);
  wire          pick_buf = !full0;
  wire [RW-1:0] pick_ring = ring_q[pick_buf];
  wire          pick_valid = (full0 || full1) && !final_answer;
  wire          pick_drop = bad_q[pick_buf] || killed_q[pick_buf] || kill_data[pick_ring];
  wire          pick_look = pick_valid && !pick_drop && ats[pick_ring];
  wire          pick_direct = pick_valid && !pick_drop && !ats[pick_ring] && queue_room;
  wire          pick_discard = pick_valid && pick_drop;
  wire          final_go = pick_look && final_take;

  assign final_valid   = pick_look && !final_busy_q && queue_room;
  assign final_ring    = pick_ring;
  assign final_page    = iova_q[pick_buf][CM_DMA_PAGE_LO+:CM_PAGE_W];
  assign final_reserve = final_busy_q;

  // FINAL ANSWER
  wire [RW-1:0] answer_ring = ring_q[final_buf_q];
  wire answer_hit = final_answer && an_hit;
  wire answer_miss = final_answer && !an_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_busy_q <= 1'b0;
      final_buf_q  <= 1'b0;
    end else if (final_go) begin
      final_busy_q <= 1'b1;
      final_buf_q  <= pick_buf;
    end else if (final_answer) begin
      final_busy_q <= 1'b0;
    end
  end

  // QUEUE WRITE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid    <= 1'b0;
      entry_ring     <= {RW{1'b0}};
      entry_buf      <= 1'b0;
      entry_addr     <= {CM_DMA_LINE_W{1'b0}};
      entry_at       <= CM_AT_UNTRANSLATED;
      entry_numbered <= 1'b0;
      entry_killed   <= 1'b0;
    end else begin
      entry_valid <= answer_hit || pick_direct;
      if (answer_hit) begin
        entry_ring     <= answer_ring;
        entry_buf      <= final_buf_q;
        entry_addr     <= {an_addr, iova_q[final_buf_q][CM_DMA_PAGE_LO-1:0]};
        entry_at       <= an_untr ? CM_AT_UNTRANSLATED : CM_AT_TRANSLATED;
        entry_numbered <= 1'b1;
        entry_killed   <= killed_q[final_buf_q] || kill_data[answer_ring] || ats_off[answer_ring];
      end else begin
        entry_ring     <= pick_ring;
        entry_buf      <= pick_buf;
        entry_addr     <= iova_q[pick_buf];
        entry_at       <= CM_AT_UNTRANSLATED;
        entry_numbered <= 1'b0;
        entry_killed   <= 1'b0;
      end
    end
  end

  // BUFFER STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NB; b = b + 1) begin
        state_q[b] <= ST_FREE;
        ring_q[b]  <= {RW{1'b0}};
        iova_q[b]  <= {CM_DMA_LINE_W{1'b0}};
      end
      killed_q <= {NB{1'b0}};
      bad_q    <= {NB{1'b0}};
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        if (state_q[b] != ST_FREE && kill_data[ring_q[b]]) begin
          killed_q[b] <= 1'b1;
        end

        if (alloc_go && alloc_buf == b[0]) begin
          state_q[b]  <= ST_REQ;
          ring_q[b]   <= alloc_ring;
          iova_q[b]   <= alloc_iova;
          killed_q[b] <= 1'b0;
          bad_q[b]    <= 1'b0;
        end
        if (req_accept && req_buf_q == b[0]) begin
          state_q[b] <= ST_GNT;
        end
        if (pool_dma_gnt_valid && grant_buf == b[0]) begin
          state_q[b] <= pool_dma_gnt_ok ? ST_FILL : ST_FREE;
        end
        if (pool_dma_word_valid && fill_buf == b[0] && pool_dma_word_bad) begin
          bad_q[b] <= 1'b1;
        end
        if (fill_last && fill_buf == b[0]) begin
          state_q[b] <= ST_FULL;
        end
        if ((pick_discard || pick_direct) && pick_buf == b[0]) begin
          state_q[b] <= pick_direct ? ST_OUT : ST_FREE;
        end
        if (final_go && pick_buf == b[0]) begin
          state_q[b] <= ST_LOOK;
        end
        if (final_answer && final_buf_q == b[0]) begin
          state_q[b] <= an_hit ? ST_OUT : ST_FREE;
        end
        if (release_valid && release_buf == b[0]) begin
          state_q[b] <= ST_FREE;
        end
      end
    end
  end

  // WORDS
  always @(posedge clk) begin
    if (pool_dma_word_valid) begin
      data_q[fill_buf][CM_WORD_W*word_index_q+:CM_WORD_W] <= pool_dma_word_data;
    end
  end

  assign buf_data = {data_q[1], data_q[0]};

  // EVENTS
  wire gnt_refused = pool_dma_gnt_valid && !pool_dma_gnt_ok;

  always @(*) begin
    entry_end  = {NR{1'b0}};
    discard    = {NR{1'b0}};
    final_miss = {NR{1'b0}};
    if (gnt_refused) begin
      entry_end[ring_q[grant_buf]] = 1'b1;
    end
    if (pick_discard) begin
      entry_end[pick_ring] = 1'b1;
      discard[pick_ring]   = 1'b1;
    end
    if (answer_miss) begin
      entry_end[answer_ring]  = 1'b1;
      discard[answer_ring]    = 1'b1;
      final_miss[answer_ring] = 1'b1;
    end
  end

endmodule
