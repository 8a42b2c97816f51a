module prove_pool_take (
    input wire        clk,
    input wire        rst_n,
    input wire        hrt_pool_req_valid,
    input wire [ 5:0] hrt_pool_req_func,
    input wire [ 3:0] hrt_pool_req_words,
    input wire [32:0] hrt_pool_claim,
    input wire        dma_pool_req_valid,
    input wire [ 5:0] dma_pool_req_func,
    input wire        seed_take_valid,
    input wire [ 5:0] seed_take_func,
    input wire [32:0] seed_wait,
    input wire        hrt_job_full,
    input wire        dma_job_full,
    input wire        seed_job_full,
    input wire        job_done,
    input wire [ 5:0] job_done_func,
    input wire        commit_valid,
    input wire [ 5:0] commit_func,
    input wire [32:0] zeroizing,
    input wire [32:0] zero_clear,
    input wire [ 5:0] watch                // the pool under watch, any function
);

  localparam POOL_WORDS = 512;
  localparam DIGEST_WORDS = 8;

  wire         pool_hrt_req_ready;
  wire         pool_hrt_gnt_valid;
  wire [  3:0] pool_hrt_gnt_words;
  wire         pool_hrt_gnt_blocked;
  wire [ 32:0] pool_hrt_nonempty;
  wire         pool_dma_req_ready;
  wire         pool_dma_gnt_valid;
  wire         pool_dma_gnt_ok;
  wire [ 32:0] pool_dma_avail;
  wire         seed_take_ready;
  wire         seed_gnt_valid;
  wire         seed_gnt_ok;
  wire         hrt_job_push;
  wire         dma_job_push;
  wire         seed_job_push;
  wire [ 19:0] job_data;
  wire [329:0] level;
  wire [329:0] level_hrt;
  wire [ 32:0] drain_busy;
  wire         take_valid;
  wire [  5:0] take_func;
  wire [  4:0] take_words;

  cm_pool_take dut (
      .clk(clk),
      .rst_n(rst_n),
      .hrt_pool_req_valid(hrt_pool_req_valid),
      .pool_hrt_req_ready(pool_hrt_req_ready),
      .hrt_pool_req_func(hrt_pool_req_func),
      .hrt_pool_req_words(hrt_pool_req_words),
      .pool_hrt_gnt_valid(pool_hrt_gnt_valid),
      .pool_hrt_gnt_words(pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_nonempty(pool_hrt_nonempty),
      .hrt_pool_claim(hrt_pool_claim),
      .dma_pool_req_valid(dma_pool_req_valid),
      .pool_dma_req_ready(pool_dma_req_ready),
      .dma_pool_req_func(dma_pool_req_func),
      .pool_dma_gnt_valid(pool_dma_gnt_valid),
      .pool_dma_gnt_ok(pool_dma_gnt_ok),
      .pool_dma_avail(pool_dma_avail),
      .seed_take_valid(seed_take_valid),
      .seed_take_ready(seed_take_ready),
      .seed_take_func(seed_take_func),
      .seed_gnt_valid(seed_gnt_valid),
      .seed_gnt_ok(seed_gnt_ok),
      .seed_wait(seed_wait),
      .hrt_job_full(hrt_job_full),
      .dma_job_full(dma_job_full),
      .seed_job_full(seed_job_full),
      .hrt_job_push(hrt_job_push),
      .dma_job_push(dma_job_push),
      .seed_job_push(seed_job_push),
      .job_data(job_data),
      .job_done(job_done),
      .job_done_func(job_done_func),
      .commit_valid(commit_valid),
      .commit_func(commit_func),
      .zeroizing(zeroizing),
      .zero_clear(zero_clear),
      .level(level),
      .level_hrt(level_hrt),
      .drain_busy(drain_busy),
      .take_valid(take_valid),
      .take_func(take_func),
      .take_words(take_words)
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

  // WATCHED POOL
  reg [5:0] watch_q;

  always @(posedge clk) begin
    watch_q <= watch;
  end

  always @(*) begin
    assume (watch < 6'd33);
    if (started) begin
      assume (watch == watch_q);
    end
  end

  // WORDS COMMITTED AND HANDED OUT
  // The pool is a ring of 512 words. Words are handed out from the ring in
  // order, and a job owns its words until the next lap.
  wire        job_push = hrt_job_push || dma_job_push || seed_job_push;
  wire [ 5:0] job_func = job_data[19:14];
  wire [ 8:0] job_start = job_data[13:5];
  wire [ 4:0] job_words = job_data[4:0];
  wire        job_watch = job_push && job_func == watch;
  wire        commit_watch = commit_valid && commit_func == watch;

  reg  [10:0] held_q;  // committed words not yet handed out
  reg  [ 8:0] next_q;  // first word not yet handed out

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 11'd0;
      next_q <= 9'd0;
    end else if (zero_clear[watch]) begin
      held_q <= 11'd0;
      next_q <= 9'd0;
    end else begin
      held_q <= held_q + (commit_watch ? DIGEST_WORDS : 0) - (job_watch ? job_words : 0);
      next_q <= next_q + (job_watch ? job_words : 9'd0);
    end
  end

  // Refill commits only into free words, and a zeroize lets grants already
  // issued finish before it clears the pointers.
  always @(*) begin
    if (commit_watch) begin
      assume (held_q <= POOL_WORDS - DIGEST_WORDS);
    end
    if (zero_clear[watch]) begin
      assume (!drain_busy[watch]);
    end
  end

  // HELD-READ REQUEST IN FLIGHT
  // A job pushed in the cycle a request is accepted has already left the
  // level that the request will see, and a clear while it is in flight
  // leaves nothing to grant.
  reg         request_q;
  reg  [ 3:0] wanted_q;
  reg  [10:0] held_at_request_q;

  wire [10:0] held_left = zero_clear[watch] ? 11'd0 : held_q - (job_watch ? job_words : 11'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q         <= 1'b0;
      wanted_q          <= 4'd0;
      held_at_request_q <= 11'd0;
    end else if (hrt_pool_req_valid && pool_hrt_req_ready) begin
      request_q         <= hrt_pool_req_func == watch;
      wanted_q          <= hrt_pool_req_words;
      held_at_request_q <= held_left;
    end else begin
      if (pool_hrt_gnt_valid) begin
        request_q <= 1'b0;
      end
      if (zero_clear[watch]) begin
        held_at_request_q <= 11'd0;
      end
    end
  end

  // PROPERTIES
  // The level and read pointer of the watched pool run one take ahead of the
  // words handed out, because a take is counted a cycle before its job.
  wire [9:0] level_watch = level[watch*10+:10];
  wire [4:0] take_ahead = (take_valid && take_func == watch) ? take_words : 5'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      take_level : assert ({1'b0, level_watch} + take_ahead == held_q && held_q <= POOL_WORDS);
      take_pointer : assert (dut.rd_ptr_q[watch] == next_q + take_ahead);
      if (dut.req_s2 && dut.func_s2 == watch) begin
        take_stage : assert (dut.rd_ptr_s2 == dut.rd_ptr_q[watch] && dut.level_s2 <= level_watch);
      end
    end
    if (rst_n && job_watch) begin
      take_next : assert (job_start == next_q);
      take_held : assert (job_words != 5'd0 && job_words <= held_q);
    end
    if (rst_n && request_q && pool_hrt_gnt_valid) begin
      take_min :
      assert (pool_hrt_gnt_words <= wanted_q &&
                         (pool_hrt_gnt_blocked || pool_hrt_gnt_words == wanted_q ||
                          pool_hrt_gnt_words >= held_at_request_q));
    end
  end

endmodule
