module cm_pool_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cnd_pool_valid,
    input logic         pool_cnd_ready,
    input logic [255:0] cnd_pool_digest,
    input logic         hrt_pool_req_valid,
    input logic         pool_hrt_req_ready,
    input logic [  5:0] hrt_pool_req_func,
    input logic [  3:0] hrt_pool_req_words,
    input logic         pool_hrt_gnt_valid,
    input logic [  3:0] pool_hrt_gnt_words,
    input logic         pool_hrt_word_valid,
    input logic         dma_pool_req_valid,
    input logic         pool_dma_req_ready,
    input logic [  5:0] dma_pool_req_func,
    input logic         pool_dma_gnt_valid,
    input logic         pool_dma_gnt_ok,
    input logic         pool_dma_word_valid,
    input logic [ 32:0] pool_hrt_nonempty,
    input logic [ 32:0] ctl_flr_busy,
    input logic [ 32:0] pool_flr_done,
    input logic [329:0] level,
    input logic [329:0] pending,
    input logic [ 32:0] zeroizing,
    input logic         take_valid,
    input logic [  5:0] take_func,
    input logic [  4:0] take_words,
    input logic         dma_job_push,
    input logic [ 19:0] job_data,
    input logic [ 32:0] hrt_pool_claim,
    input logic [329:0] pool_hrt_level,
    input logic [ 32:0] pool_dma_avail,
    input logic         seed_req_valid,
    input logic         seed_req_ready,
    input logic [  5:0] seed_req_instance,
    input logic         seed_req_gen,
    input logic         seed_rsp_valid,
    input logic         seed_rsp_ready,
    input logic [  5:0] seed_rsp_instance,
    input logic         seed_rsp_gen,
    input logic [127:0] seed_rsp_data,
    input logic         seed_rsp_last,
    input logic [  1:0] seed_rsp_status,
    input logic         seed_gnt_valid,
    input logic         seed_gnt_ok,
    input logic         seed_job_push,
    input logic         seed_word_valid,
    input logic [ 31:0] seed_word_data,
    input logic         seed_word_bad
);

  logic [329:0] level_prev;
  int hrt_open;
  int dma_open;
  int hrt_words_owed;
  int dma_words_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev <= '0;
      hrt_open <= 0;
      dma_open <= 0;
      hrt_words_owed <= 0;
      dma_words_owed <= 0;
    end else begin
      level_prev <= level;
      hrt_open <= hrt_open + (hrt_pool_req_valid && pool_hrt_req_ready) - pool_hrt_gnt_valid;
      dma_open <= dma_open + (dma_pool_req_valid && pool_dma_req_ready) - pool_dma_gnt_valid;
      hrt_words_owed <= hrt_words_owed + (pool_hrt_gnt_valid ? pool_hrt_gnt_words : 0) -
                        pool_hrt_word_valid;
      dma_words_owed <= dma_words_owed + ((pool_dma_gnt_valid && pool_dma_gnt_ok) ? 16 : 0) -
                        pool_dma_word_valid;
    end
  end

  // HANDSHAKES
  a_cnd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnd_pool_valid && !pool_cnd_ready |=> cnd_pool_valid && $stable(
      cnd_pool_digest
  ))
  else $error("digest dropped or changed before the pool took it");

  a_hrt_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_pool_req_valid && !pool_hrt_req_ready |=>
      hrt_pool_req_valid && $stable(
      hrt_pool_req_func
  ) && $stable(
      hrt_pool_req_words
  ))
  else $error("held-read take request dropped or changed while waiting");

  a_dma_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_pool_req_valid && !pool_dma_req_ready |=> dma_pool_req_valid && $stable(
      dma_pool_req_func
  ))
  else $error("DMA take request dropped or changed while waiting");

  a_hrt_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n) pool_hrt_gnt_valid |-> hrt_open > 0)
  else $error("held-read grant with no request open");

  a_dma_grant_open :
  assert property (@(posedge clk) disable iff (!rst_n) pool_dma_gnt_valid |-> dma_open > 0)
  else $error("DMA grant with no request open");

  a_hrt_words_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pool_hrt_word_valid |-> hrt_words_owed > 0)
  else $error("held-read word beyond its grants");

  a_dma_words_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pool_dma_word_valid |-> dma_words_owed > 0)
  else $error("DMA word beyond its grants");

  // GRANTS
  a_grant_within_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> take_words <= level_prev[take_func*10+:10])
  else $error("pool %0d granted %0d words above its level", take_func, take_words);

  a_dma_sixteen :
  assert property (@(posedge clk) disable iff (!rst_n) dma_job_push |-> job_data[4:0] == 5'd16)
  else $error("DMA grant of %0d words", job_data[4:0]);

  a_zeroize_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_hrt_nonempty & zeroizing) == '0)
  else $error("pool shown non-empty while being zeroized");

  a_flr_done :
  // The done flags are registered, so they may outlast the busy flag by the
  // cycle in which function control sees them and ends the FLR.
  assert property (@(posedge clk) disable iff (!rst_n)
      (pool_flr_done & ~ctl_flr_busy & ~$past(ctl_flr_busy)) == '0)
  else $error("pool_flr_done without FLR");

  // RING TAKES AGAINST HELD-READ CLAIMS
  // A ring take must never remove words a held read was promised. The tracker
  // decides on the level exported one cycle earlier and shows its claim one
  // cycle after the decision, so a ring request accepted in cycle a must be
  // refused when a claim is up in cycle a+2, and from a+1 until the take is
  // in the level the exported level must already leave out its 16 words.
  for (genvar f = 0; f < 33; f++) begin : g_ring
    wire accept_f = dma_pool_req_valid && pool_dma_req_ready && dma_pool_req_func == f;
    wire [9:0] after_take = (level[f*10+:10] >= 10'd16) ? level[f*10+:10] - 10'd16 : 10'd0;
    wire export_ok = pool_hrt_level[f*10+:10] <= after_take;

    a_ring_claim_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept_f ##2 hrt_pool_claim[f] |-> ##2 pool_dma_gnt_valid && !pool_dma_gnt_ok)
    else $error("ring take granted on pool %0d while a held read had a claim", f);

    a_ring_export :
    assert property (@(posedge clk) disable iff (!rst_n) accept_f |=> export_ok [* 3])
    else $error("pool %0d exported words of a ring take in flight", f);

    a_ring_avail :
    assert property (@(posedge clk) disable iff (!rst_n) pool_dma_avail[f] |-> !$past(
        hrt_pool_claim[f]
    ))
    else $error("pool %0d shown available to the ring with a held-read claim", f);
  end

  // SEEDS
  localparam int SEED_BOUND = 2000;

  wire seed_accept = seed_req_valid && seed_req_ready;
  wire seed_beat = seed_rsp_valid && seed_rsp_ready;
  wire seed_answered = seed_beat && seed_rsp_last;
  wire seed_stall = seed_rsp_valid && !seed_rsp_ready;

  int seed_words_owed;
  int seed_words_since;  // seed words since the last whole seed was answered
  logic seed_bad_since;
  logic [1:0] seed_beat_q;
  logic [31:0] seed_recent[16];  // the last 16 seed words, oldest first

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_words_owed <= 0;
      seed_words_since <= 0;
      seed_bad_since <= 1'b0;
      seed_beat_q <= 2'd0;
    end else begin
      seed_words_owed <= seed_words_owed + (seed_job_push ? 16 : 0) - seed_word_valid;
      if (seed_beat) seed_beat_q <= seed_rsp_last ? 2'd0 : seed_beat_q + 2'd1;
      if (seed_word_valid) begin
        seed_words_since <= seed_words_since + 1;
        seed_bad_since   <= seed_bad_since || seed_word_bad;
        for (int i = 0; i < 15; i++) seed_recent[i] <= seed_recent[i+1];
        seed_recent[15] <= seed_word_data;
      end else if (seed_answered && seed_rsp_status == 2'd0 ||
                   seed_answered && seed_words_since == 16 && seed_bad_since) begin
        seed_words_since <= 0;
        seed_bad_since   <= 1'b0;
      end
    end
  end

  a_seed_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seed_stall |=> seed_rsp_valid && $stable(
      {seed_rsp_instance, seed_rsp_gen, seed_rsp_data, seed_rsp_last, seed_rsp_status}
  ))
  else $error("seed answer beat dropped or changed while waiting");

  a_seed_sixteen :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_gnt_valid |-> seed_job_push == seed_gnt_ok && (!seed_job_push || job_data[4:0] == 5'd16))
  else $error("seed take not of 16 words or none");

  a_seed_words_granted :
  assert property (@(posedge clk) disable iff (!rst_n) seed_word_valid |-> seed_words_owed > 0)
  else $error("seed word beyond its take");

  a_seed_ok_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_beat && seed_rsp_status == 2'd0 |-> seed_rsp_last == (seed_beat_q == 2'd2))
  else $error("OK seed answer not of three beats");

  a_seed_refusal_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_beat && seed_rsp_status != 2'd0 |-> seed_rsp_last && seed_beat_q == 2'd0 &&
      seed_rsp_data == '0)
  else $error("seed answer %0d longer than one beat or with data", seed_rsp_status);

  // An OK answer carries the first 12 of 16 words just taken, none bad, word
  // 4k in bits 127:96 of beat k
  a_seed_ok_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_beat && seed_rsp_status == 2'd0 && seed_beat_q == 2'd0 |->
      seed_words_since == 16 && !seed_bad_since)
  else $error("OK seed answer after %0d words of a take", seed_words_since);

  a_seed_ok_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_beat && seed_rsp_status == 2'd0 |-> seed_rsp_data == {
        seed_recent[4*seed_beat_q],
        seed_recent[4*seed_beat_q+1],
        seed_recent[4*seed_beat_q+2],
        seed_recent[4*seed_beat_q+3]
      })
  else $error("seed beat %0d does not carry its pool words in order", seed_beat_q);

  // REQUESTS AND THEIR ANSWERS
  // Each request is timed from its take to the last beat of its own answer,
  // less the cycles an answer beat waits on a stalled port. A request judged
  // while the function holds another one whose answer has not begun must be
  // refused within 16 such cycles. With a single generation bit a refusal
  // and the held request can carry the same bit, so a one-beat answer other
  // than OK goes to the oldest open request that had to be refused.
  localparam int REFUSE_BOUND = 16;

  typedef struct {
    int          id;
    logic [5:0]  func;
    logic        gen;
    logic        judged;
    logic        refuse;  // the function held another request when this one was judged
    logic        offered;  // the first beat of its answer has been on the port
    int          age;
  } seed_req_t;

  seed_req_t seed_open[$];
  int seed_holder[33];  // id of the request each function may hold, or -1
  int seed_next_id;
  int seed_open_max_q;
  logic [5:0] seed_open_max_func_q;
  int seed_age_max_q;
  logic [5:0] seed_age_func_q;
  int seed_refuse_age_q;
  logic [5:0] seed_refuse_func_q;
  logic seed_offer_seen;

  function automatic int seed_answered_index(logic [5:0] func, logic gen, logic refusal);
    int found = -1;
    foreach (seed_open[i]) begin
      if (seed_open[i].func != func || seed_open[i].gen != gen) continue;
      if (refusal && seed_open[i].refuse) return i;
      if (found < 0) found = i;
    end
    return found;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    int i;
    int count[64];
    int age_max;
    int refuse_age;
    int open_max;
    logic [5:0] age_func;
    logic [5:0] refuse_func;
    logic [5:0] open_func;
    if (!rst_n) begin
      seed_open.delete();
      foreach (seed_holder[f]) seed_holder[f] <= -1;
      seed_next_id         <= 0;
      seed_offer_seen      <= 1'b0;
      seed_open_max_q      <= 0;
      seed_open_max_func_q <= '0;
      seed_age_max_q       <= 0;
      seed_age_func_q      <= '0;
      seed_refuse_age_q    <= 0;
      seed_refuse_func_q   <= '0;
    end else begin
      if (!seed_stall) foreach (seed_open[j]) seed_open[j].age++;

      // First beat of an answer on the port
      if (seed_rsp_valid && seed_beat_q == 2'd0 && !seed_offer_seen) begin
        i = seed_answered_index(seed_rsp_instance, seed_rsp_gen, seed_rsp_status != 2'd0);
        if (i >= 0) seed_open[i].offered = 1'b1;
      end
      seed_offer_seen <= seed_rsp_valid && !seed_beat && seed_beat_q == 2'd0;

      // Judged in the cycle after the take
      foreach (seed_open[j]) begin
        if (seed_open[j].judged) continue;
        seed_open[j].judged = 1'b1;
        if (seed_open[j].func > 6'd32) continue;
        i = -1;
        foreach (seed_open[h]) if (seed_open[h].id == seed_holder[seed_open[j].func]) i = h;
        if (i >= 0 && !seed_open[i].offered) seed_open[j].refuse = 1'b1;
        else seed_holder[seed_open[j].func] <= seed_open[j].id;
      end

      // Ages, with the request answered in this cycle still counted
      age_max = 0;
      refuse_age = 0;
      age_func = '0;
      refuse_func = '0;
      foreach (seed_open[j]) begin
        if (seed_open[j].age > age_max) begin
          age_max  = seed_open[j].age;
          age_func = seed_open[j].func;
        end
        if (seed_open[j].refuse && seed_open[j].age > refuse_age) begin
          refuse_age  = seed_open[j].age;
          refuse_func = seed_open[j].func;
        end
      end

      if (seed_answered) begin
        i = seed_answered_index(seed_rsp_instance, seed_rsp_gen, seed_rsp_status != 2'd0);
        if (i >= 0) seed_open.delete(i);
      end
      if (seed_accept) begin
        seed_open.push_back('{seed_next_id, seed_req_instance, seed_req_gen, 1'b0, 1'b0, 1'b0, 0});
        seed_next_id <= seed_next_id + 1;
      end

      // Requests open per function once this cycle's answer and take are in
      open_max = 0;
      open_func = '0;
      foreach (count[f]) count[f] = 0;
      foreach (seed_open[j]) begin
        count[seed_open[j].func]++;
        if (count[seed_open[j].func] > open_max) begin
          open_max  = count[seed_open[j].func];
          open_func = seed_open[j].func;
        end
      end
      seed_open_max_q      <= open_max;
      seed_open_max_func_q <= open_func;
      seed_age_max_q       <= age_max;
      seed_age_func_q      <= age_func;
      seed_refuse_age_q    <= refuse_age;
      seed_refuse_func_q   <= refuse_func;
    end
  end

  a_seed_one_held :
  assert property (@(posedge clk) disable iff (!rst_n) seed_refuse_age_q <= REFUSE_BOUND)
  else $error("function %0d holds a second seed request", $sampled(seed_refuse_func_q));

  a_seed_open_max :
  assert property (@(posedge clk) disable iff (!rst_n) seed_open_max_q <= 2)
  else
    $error(
        "function %0d has %0d seed requests open",
        $sampled(seed_open_max_func_q),
        $sampled(seed_open_max_q)
    );

  a_seed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seed_age_max_q <= SEED_BOUND)
  else
    $error(
        "seed request of function %0d open for %0d cycles",
        $sampled(seed_age_func_q),
        $sampled(seed_age_max_q)
    );

  // LEVELS
  for (genvar f = 0; f < 33; f++) begin : g_func
    a_level_max :
    assert property (@(posedge clk) disable iff (!rst_n) level[f*10+:10] <= 10'd512)
    else $error("pool %0d level above 512", f);

    a_fill_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        level[f*10+:10] + pending[f*10+:10] <= 11'd512)
    else $error("pool %0d level and pending refill above 512", f);
  end

endmodule

bind cm_pool cm_pool_chk u_cm_pool_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cnd_pool_valid     (cnd_pool_valid),
    .pool_cnd_ready     (pool_cnd_ready),
    .cnd_pool_digest    (cnd_pool_digest),
    .hrt_pool_req_valid (hrt_pool_req_valid),
    .pool_hrt_req_ready (pool_hrt_req_ready),
    .hrt_pool_req_func  (hrt_pool_req_func),
    .hrt_pool_req_words (hrt_pool_req_words),
    .pool_hrt_gnt_valid (pool_hrt_gnt_valid),
    .pool_hrt_gnt_words (pool_hrt_gnt_words),
    .pool_hrt_word_valid(pool_hrt_word_valid),
    .dma_pool_req_valid (dma_pool_req_valid),
    .pool_dma_req_ready (pool_dma_req_ready),
    .dma_pool_req_func  (dma_pool_req_func),
    .pool_dma_gnt_valid (pool_dma_gnt_valid),
    .pool_dma_gnt_ok    (pool_dma_gnt_ok),
    .pool_dma_word_valid(pool_dma_word_valid),
    .pool_hrt_nonempty  (pool_hrt_nonempty),
    .ctl_flr_busy       (ctl_flr_busy),
    .pool_flr_done      (pool_flr_done),
    .level              (level),
    .pending            (pending),
    .zeroizing          (zeroizing),
    .take_valid         (take_valid),
    .take_func          (take_func),
    .take_words         (take_words),
    .dma_job_push       (dma_job_push),
    .job_data           (job_data),
    .hrt_pool_claim     (hrt_pool_claim),
    .pool_hrt_level     (pool_hrt_level),
    .pool_dma_avail     (pool_dma_avail),
    .seed_req_valid     (seed_req_valid),
    .seed_req_ready     (seed_req_ready),
    .seed_req_instance  (seed_req_instance),
    .seed_req_gen       (seed_req_gen),
    .seed_rsp_valid     (seed_rsp_valid),
    .seed_rsp_ready     (seed_rsp_ready),
    .seed_rsp_instance  (seed_rsp_instance),
    .seed_rsp_gen       (seed_rsp_gen),
    .seed_rsp_data      (seed_rsp_data),
    .seed_rsp_last      (seed_rsp_last),
    .seed_rsp_status    (seed_rsp_status),
    .seed_gnt_valid     (seed_gnt_valid),
    .seed_gnt_ok        (seed_gnt_ok),
    .seed_job_push      (seed_job_push),
    .seed_word_valid    (seed_word_valid),
    .seed_word_data     (seed_word_data),
    .seed_word_bad      (seed_word_bad)
);
