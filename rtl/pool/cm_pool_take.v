// Take stage: grants for held reads, seeds and DMA, pool levels and read pointers.
`include "cm_widths.vh"

module cm_pool_take (
    input wire clk,
    input wire rst_n,

    // HELD-READ TRACKER
    input  wire                  hrt_pool_req_valid,
    output wire                  pool_hrt_req_ready,
    input  wire [`CM_FUNC_W-1:0] hrt_pool_req_func,
    input  wire [           3:0] hrt_pool_req_words,
    output reg                   pool_hrt_gnt_valid,
    output reg  [           3:0] pool_hrt_gnt_words,
    output reg                   pool_hrt_gnt_blocked,
    output wire [ `CM_NFUNC-1:0] pool_hrt_nonempty,
    input  wire [ `CM_NFUNC-1:0] hrt_pool_claim,

    // DMA RING ENGINE
    input  wire                  dma_pool_req_valid,
    output wire                  pool_dma_req_ready,
    input  wire [`CM_FUNC_W-1:0] dma_pool_req_func,
    output reg                   pool_dma_gnt_valid,
    output reg                   pool_dma_gnt_ok,
    output reg  [ `CM_NFUNC-1:0] pool_dma_avail,

    // SEEDS
    input  wire                  seed_take_valid,
    output wire                  seed_take_ready,
    input  wire [`CM_FUNC_W-1:0] seed_take_func,
    output reg                   seed_gnt_valid,
    output reg                   seed_gnt_ok,
    input  wire [ `CM_NFUNC-1:0] seed_wait,

    // FETCH JOBS
    input  wire                  hrt_job_full,
    input  wire                  dma_job_full,
    input  wire                  seed_job_full,
    output reg                   hrt_job_push,
    output reg                   dma_job_push,
    output reg                   seed_job_push,
    output reg  [ `CM_JOB_W-1:0] job_data,       // {func, start address, words}
    input  wire                  job_done,
    input  wire [`CM_FUNC_W-1:0] job_done_func,

    // POOL STATE
    input  wire                             commit_valid,
    input  wire [           `CM_FUNC_W-1:0] commit_func,
    input  wire [            `CM_NFUNC-1:0] zeroizing,
    input  wire [            `CM_NFUNC-1:0] zero_clear,
    output wire [`CM_NFUNC*`CM_LEVEL_W-1:0] level,
    output wire [`CM_NFUNC*`CM_LEVEL_W-1:0] level_hrt,     // less any 16-word take in flight
    output wire [            `CM_NFUNC-1:0] drain_busy,
    output reg                              take_valid,
    output reg  [           `CM_FUNC_W-1:0] take_func,
    output reg  [           `CM_TAKE_W-1:0] take_words
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam JOB_CNT_W = 4;

  reg  [CM_LEVEL_W-1:0] level_q                                    [0:CM_NFUNC-1];
  reg  [CM_POOL_AW-1:0] rd_ptr_q                                   [0:CM_NFUNC-1];
  reg  [ JOB_CNT_W-1:0] jobs_q                                     [0:CM_NFUNC-1];

  // Stage 1 holds the request, stage 2 the selected pool state. A take of
  // 16 words, for a ring entry or a seed, spends one cycle in stage 0 first.
  reg                   req_s0;
  reg                   seed_s0;
  reg  [ CM_FUNC_W-1:0] func_s0;
  reg                   req_s1;
  reg                   whole_s1;
  reg                   seed_s1;
  reg  [ CM_FUNC_W-1:0] func_s1;
  reg  [           3:0] words_s1;
  reg                   req_s2;
  reg                   whole_s2;
  reg                   seed_s2;
  reg  [ CM_FUNC_W-1:0] func_s2;
  reg  [           3:0] words_s2;
  reg  [CM_LEVEL_W-1:0] level_s2;
  reg  [CM_POOL_AW-1:0] rd_ptr_s2;
  reg                   blocked_s2;

  // ACCEPT
  // One request is in the stages at a time, so a grant always sees the level
  // left by the previous one.
  wire                  stage_free = !req_s0 && !req_s1 && !req_s2;
  assign pool_hrt_req_ready = stage_free && !hrt_job_full;
  assign seed_take_ready = stage_free && !seed_job_full && !hrt_pool_req_valid;
  assign pool_dma_req_ready = stage_free && !dma_job_full && !hrt_pool_req_valid &&
                              !seed_take_valid;

  wire hrt_accept = hrt_pool_req_valid && pool_hrt_req_ready;
  wire seed_accept = seed_take_valid && seed_take_ready;
  wire dma_accept = dma_pool_req_valid && pool_dma_req_ready;

  // RING AND SEED TAKES AGAINST HELD-READ CLAIMS
  // The tracker decides on the level exported one cycle earlier, and its claim
  // reaches this unit one cycle after the decision. For a ring or seed
  // request accepted in cycle a:
  //   - A read decided in a+1 or earlier shows its claim by a+2, when the ring
  //     request is checked in stage 1, and the ring grant is refused.
  //   - A read decided in a+2 to a+4 sees the level exported in a+1 to a+3,
  //     which leaves out the 16 words while the request is in stages 0 to 2.
  //   - A read decided later sees the level after the take.
  // A refused request still lowers the exported level for those three cycles,
  // and a read may then wait a few cycles instead of being served at once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s0  <= 1'b0;
      seed_s0 <= 1'b0;
      func_s0 <= {CM_FUNC_W{1'b0}};
    end else begin
      req_s0 <= seed_accept || dma_accept;
      if (seed_accept) begin
        seed_s0 <= 1'b1;
        func_s0 <= seed_take_func;
      end else if (dma_accept) begin
        seed_s0 <= 1'b0;
        func_s0 <= dma_pool_req_func;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1   <= 1'b0;
      whole_s1 <= 1'b0;
      seed_s1  <= 1'b0;
      func_s1  <= {CM_FUNC_W{1'b0}};
      words_s1 <= 4'd0;
    end else begin
      req_s1 <= hrt_accept || req_s0;
      if (hrt_accept) begin
        whole_s1 <= 1'b0;
        seed_s1  <= 1'b0;
        func_s1  <= hrt_pool_req_func;
        words_s1 <= hrt_pool_req_words;
      end else if (req_s0) begin
        whole_s1 <= 1'b1;
        seed_s1  <= seed_s0;
        func_s1  <= func_s0;
        words_s1 <= 4'd0;
      end
    end
  end

  // SELECT POOL STATE
  wire func_ok_s1 = (func_s1 < CM_NFUNC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s2     <= 1'b0;
      whole_s2   <= 1'b0;
      seed_s2    <= 1'b0;
      func_s2    <= {CM_FUNC_W{1'b0}};
      words_s2   <= 4'd0;
      level_s2   <= {CM_LEVEL_W{1'b0}};
      rd_ptr_s2  <= {CM_POOL_AW{1'b0}};
      blocked_s2 <= 1'b0;
    end else begin
      req_s2 <= req_s1;
      if (req_s1) begin
        whole_s2 <= whole_s1;
        seed_s2 <= seed_s1;
        func_s2 <= func_s1;
        words_s2 <= words_s1;
        level_s2 <= func_ok_s1 ? level_q[func_s1] : {CM_LEVEL_W{1'b0}};
        rd_ptr_s2 <= func_ok_s1 ? rd_ptr_q[func_s1] : {CM_POOL_AW{1'b0}};
        blocked_s2 <= !func_ok_s1 || zeroizing[func_s1] || (whole_s1 && hrt_pool_claim[func_s1]);
      end
    end
  end

  // GRANT
  wire whole_ok = !blocked_s2 && (level_s2 >= CM_DMA_GRANT_WORDS);
  wire [CM_TAKE_W-1:0] hrt_words = blocked_s2 ? {CM_TAKE_W{1'b0}} :
                         (level_s2 < {6'd0, words_s2}) ? level_s2[CM_TAKE_W-1:0] : {1'b0, words_s2};
  wire [CM_TAKE_W-1:0] grant_s2 = whole_s2 ? (whole_ok ? CM_DMA_GRANT_WORDS[CM_TAKE_W-1:0] : {CM_TAKE_W{1'b0}}) : hrt_words;
  wire take_s2 = req_s2 && (grant_s2 != {CM_TAKE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_hrt_gnt_valid   <= 1'b0;
      pool_hrt_gnt_words   <= 4'd0;
      pool_hrt_gnt_blocked <= 1'b0;
      pool_dma_gnt_valid   <= 1'b0;
      pool_dma_gnt_ok      <= 1'b0;
      seed_gnt_valid       <= 1'b0;
      seed_gnt_ok          <= 1'b0;
      hrt_job_push         <= 1'b0;
      dma_job_push         <= 1'b0;
      seed_job_push        <= 1'b0;
      job_data             <= {CM_JOB_W{1'b0}};
      take_valid           <= 1'b0;
      take_func            <= {CM_FUNC_W{1'b0}};
      take_words           <= {CM_TAKE_W{1'b0}};
    end else begin
      pool_hrt_gnt_valid   <= req_s2 && !whole_s2;
      pool_hrt_gnt_words   <= hrt_words[3:0];
      pool_hrt_gnt_blocked <= blocked_s2;
      pool_dma_gnt_valid   <= req_s2 && whole_s2 && !seed_s2;
      pool_dma_gnt_ok      <= whole_ok;
      seed_gnt_valid       <= req_s2 && seed_s2;
      seed_gnt_ok          <= whole_ok;
      hrt_job_push         <= take_s2 && !whole_s2;
      dma_job_push         <= take_s2 && whole_s2 && !seed_s2;
      seed_job_push        <= take_s2 && seed_s2;
      job_data             <= {func_s2, rd_ptr_s2, grant_s2};
      take_valid           <= take_s2;
      take_func            <= func_s2;
      take_words           <= grant_s2;
    end
  end

  // LEVELS, POINTERS AND JOB COUNTS
  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_func
      wire take_f = take_s2 && (func_s2 == f);
      wire commit_f = commit_valid && (commit_func == f);
      wire done_f = job_done && (job_done_func == f);
      wire [CM_LEVEL_W-1:0] take_amount = take_f ? {5'd0, grant_s2} : {CM_LEVEL_W{1'b0}};
      wire [CM_LEVEL_W-1:0] commit_amount = commit_f ? CM_DIGEST_WORDS : {CM_LEVEL_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_q[f]  <= {CM_LEVEL_W{1'b0}};
          rd_ptr_q[f] <= {CM_POOL_AW{1'b0}};
        end else if (zero_clear[f]) begin
          level_q[f]  <= {CM_LEVEL_W{1'b0}};
          rd_ptr_q[f] <= {CM_POOL_AW{1'b0}};
        end else begin
          level_q[f]  <= level_q[f] - take_amount + commit_amount;
          rd_ptr_q[f] <= rd_ptr_q[f] + take_amount[CM_POOL_AW-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          jobs_q[f] <= {JOB_CNT_W{1'b0}};
        end else if (take_f && !done_f) begin
          jobs_q[f] <= jobs_q[f] + 1'b1;
        end else if (done_f && !take_f) begin
          jobs_q[f] <= jobs_q[f] - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pool_dma_avail[f] <= 1'b0;
        end else begin
          pool_dma_avail[f] <= (level_q[f] >= CM_DMA_GRANT_WORDS) && !hrt_pool_claim[f] &&
                               !zeroizing[f] && !seed_wait[f];
        end
      end

      wire whole_f = (req_s0 && func_s0 == f) || (req_s1 && whole_s1 && func_s1 == f) ||
                     (req_s2 && whole_s2 && func_s2 == f);
      wire [CM_LEVEL_W-1:0] whole_left = (level_q[f] >= CM_DMA_GRANT_WORDS) ?
          level_q[f] - CM_DMA_GRANT_WORDS : {CM_LEVEL_W{1'b0}};

      assign level[f*CM_LEVEL_W+:CM_LEVEL_W] = level_q[f];
      assign level_hrt[f*CM_LEVEL_W+:CM_LEVEL_W] = whole_f ? whole_left : level_q[f];
      assign pool_hrt_nonempty[f] = (level_q[f] != {CM_LEVEL_W{1'b0}}) && !zeroizing[f];
      assign drain_busy[f] = (jobs_q[f] != {JOB_CNT_W{1'b0}}) ||
                             (req_s0 && func_s0 == f) || (req_s1 && func_s1 == f) ||
                             (req_s2 && func_s2 == f);
    end
  endgenerate

endmodule
