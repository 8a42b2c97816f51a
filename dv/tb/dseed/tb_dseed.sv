module tb_dseed;

  localparam int NFUNC = 33;
  localparam int NINST = 34;
  localparam int KAT = 33;
  localparam int NBUF = 4;
  localparam int WATCHDOG = 400_000;

  localparam logic [1:0] SEED_OK = 2'd0;
  localparam logic [1:0] SEED_EMPTY = 2'd1;
  localparam logic [1:0] SEED_UNHEALTHY = 2'd2;
  localparam logic [1:0] SEED_RESET = 2'd3;

  // DUT PORTS
  logic         clk = 0;
  logic         rst_n = 0;
  logic [ 32:0] flr_req = '0;
  logic         seed_req_valid;
  logic         seed_req_ready = 0;
  logic [  5:0] seed_req_instance;
  logic         seed_req_gen;
  logic         seed_rsp_valid = 0;
  logic         seed_rsp_ready;
  logic [  5:0] seed_rsp_instance = '0;
  logic         seed_rsp_gen = 0;
  logic [127:0] seed_rsp_data = '0;
  logic         seed_rsp_last = 0;
  logic [  1:0] seed_rsp_status = '0;
  logic [ 15:0] dcmd_seed_timeout = 16'd200;
  logic         dseq_dseed_req_valid = 0;
  logic [  5:0] dseq_dseed_req_instance = '0;
  logic         dseed_dseq_done_valid;
  logic [  5:0] dseed_dseq_done_instance;
  logic         dseed_dseq_done_ok;
  logic [  1:0] dseed_dseq_done_buf;
  logic [  1:0] dseq_dseed_sel = '0;
  logic [383:0] dseed_dseq_seed;
  logic         dseq_dseed_rel_valid = 0;
  logic [  1:0] dseq_dseed_rel_buf = '0;
  logic         dseed_dkat_req_valid;
  logic         dseed_dkat_req_gen;
  logic         dkat_dseed_valid = 0;
  logic [127:0] dkat_dseed_data = '0;
  logic         dkat_dseed_last = 0;
  logic [  1:0] dkat_dseed_status = '0;
  logic         dkat_dseed_gen = 0;
  logic         dkat_busy = 0;
  logic [ 32:0] dseed_flr_done;
  logic         dseed_idle;
  logic         dseed_stat_used;
  logic         dseed_stat_fail;
  logic         dseed_stat_late;

  always #1 clk = ~clk;

  cm_dseed dut (.*);

  // RUN STATE
  string test_name;
  int checks;
  int errors;
  longint cycle;

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic logic [127:0] random_block();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // SEED SOURCE
  // Answer kinds the source can give to a request
  typedef enum int {
    ANS_OK,
    ANS_EMPTY,
    ANS_UNHEALTHY,
    ANS_RESET,
    ANS_SILENT,
    ANS_LATE,
    ANS_SHORT,
    ANS_LONG,
    ANS_WRONG_GEN
  } answer_kind_e;

  typedef struct {
    int inst;
    bit gen;
    longint due;
    int nbeats;
    logic [127:0] data[4];
    bit last[4];
    logic [1:0] status[4];
  } answer_t;

  answer_kind_e plan[NINST][$];  // kinds for the next requests, OK when empty
  int latency_min = 1;
  int latency_max = 20;
  int ready_pct = 100;
  answer_t port_answers[$];
  answer_t kat_answers[$];
  int port_beats_taken;

  function automatic answer_t make_answer(int inst, bit gen, answer_kind_e kind, longint taken);
    answer_t a;
    a.inst = inst;
    a.gen = gen;
    a.due = taken + $urandom_range(latency_max, latency_min);
    a.nbeats = 3;
    for (int i = 0; i < 4; i++) begin
      a.data[i]   = random_block();
      a.last[i]   = 0;
      a.status[i] = SEED_OK;
    end
    a.last[2] = 1;
    case (kind)
      ANS_EMPTY, ANS_UNHEALTHY, ANS_RESET: begin
        a.nbeats = 1;
        a.last[0] = 1;
        a.status[0] = (kind == ANS_EMPTY) ? SEED_EMPTY :
                      (kind == ANS_UNHEALTHY) ? SEED_UNHEALTHY : SEED_RESET;
      end
      ANS_LATE: a.due = taken + dcmd_seed_timeout + 10 + $urandom_range(10, 0);
      ANS_SHORT: begin
        a.nbeats  = 2;
        a.last[1] = 1;
        a.last[2] = 0;
      end
      ANS_LONG: begin
        a.nbeats  = 4;
        a.last[2] = 0;
        a.last[3] = 1;
      end
      default:  ;
    endcase
    return a;
  endfunction

  function automatic void schedule_answers(int inst, bit gen, longint taken);
    answer_kind_e kind = ANS_OK;
    answer_t a;
    if (plan[inst].size() != 0) kind = plan[inst].pop_front();
    if (kind == ANS_SILENT) return;
    if (kind == ANS_WRONG_GEN) begin
      a = make_answer(inst, !gen, ANS_OK, taken);
      if (inst == KAT) kat_answers.push_back(a);
      else port_answers.push_back(a);
      taken = a.due + 3;
      kind  = ANS_OK;
    end
    a = make_answer(inst, gen, kind, taken);
    if (inst == KAT) kat_answers.push_back(a);
    else port_answers.push_back(a);
  endfunction

  function automatic int next_due(ref answer_t q[$]);
    int pick = -1;
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].due <= cycle && (pick < 0 || q[i].due < q[pick].due)) pick = i;
    end
    return pick;
  endfunction

  // The beats of one answer are consecutive transfers
  initial begin
    forever begin
      @(negedge clk);
      seed_req_ready = rst_n && ($urandom_range(99, 0) < ready_pct);
      if (rst_n && !seed_rsp_valid) begin
        automatic int pick = next_due(port_answers);
        if (pick >= 0) begin
          automatic answer_t a = port_answers[pick];
          port_answers.delete(pick);
          for (int i = 0; i < a.nbeats; i++) begin
            automatic int taken = port_beats_taken;
            seed_rsp_valid    = 1;
            seed_rsp_instance = a.inst[5:0];
            seed_rsp_gen      = a.gen;
            seed_rsp_data     = a.data[i];
            seed_rsp_last     = a.last[i];
            seed_rsp_status   = a.status[i];
            do begin
              @(negedge clk);
              seed_req_ready = rst_n && ($urandom_range(99, 0) < ready_pct);
            end while (port_beats_taken == taken);
          end
          seed_rsp_valid = 0;
        end
      end
    end
  end

  // The self-test answers with one beat per cycle and no ready
  initial begin
    forever begin
      @(negedge clk);
      dkat_dseed_valid = 0;
      if (rst_n) begin
        automatic int pick = next_due(kat_answers);
        if (pick >= 0) begin
          automatic answer_t a = kat_answers[pick];
          kat_answers.delete(pick);
          for (int i = 0; i < a.nbeats; i++) begin
            dkat_dseed_valid  = 1;
            dkat_dseed_gen    = a.gen;
            dkat_dseed_data   = a.data[i];
            dkat_dseed_last   = a.last[i];
            dkat_dseed_status = a.status[i];
            @(negedge clk);
          end
          dkat_dseed_valid = 0;
        end
      end
    end
  end

  // REFERENCE MODEL
  // A request is open from its transfer until its last beat, a failure or
  // its timeout, then ended until the end is reported. A beat transferred in
  // cycle x is in time when x is at most SEED_TIMEOUT cycles after the
  // request's transfer, and it is judged with the FLR state of cycle x + 1.
  // An FLR turns an open request into a cancelled one, which holds its
  // buffer until its last beat is judged or its timeout passes. Self-test
  // requests have no timeout and fail when the self-test is not running.
  typedef enum int {
    REQ_NONE,
    REQ_OPEN,
    REQ_ENDED,
    REQ_CANCELLED
  } req_state_e;

  typedef struct {
    int buf_index;
    int inst;
    logic [383:0] seed;
  } held_t;

  req_state_e req_state[NINST];
  bit req_gen[NINST];
  longint req_taken[NINST];
  int req_timeout[NINST];
  int req_beats[NINST];
  logic [383:0] req_seed[NINST];
  bit req_ok[NINST];
  bit want_model[NINST];
  bit shown_now;
  bit shown_cancel;
  bit gen_seen[NINST];
  bit last_gen[NINST];
  held_t held_q[$];
  int flr_cleared[NFUNC];  // instance whose buffers must read zero now
  bit stray_releases;  // the test releases buffers that hold no seed
  bit beat_prev;
  bit beat_prev_kat;
  int beat_prev_inst;
  bit beat_prev_gen;
  logic [127:0] beat_prev_data;
  bit beat_prev_last;
  logic [1:0] beat_prev_status;
  int dones_ok;
  int cancels;
  int dones_failed;
  int expect_used;
  int expect_fail;
  int expect_late;
  int seen_used;
  int seen_fail;
  int seen_late;

  function automatic bit flr_of(int inst);
    return inst < NFUNC && flr_req[inst];
  endfunction

  function automatic int buffers_in_use();
    int used = held_q.size();
    for (int i = 0; i < NINST; i++) if (req_state[i] != REQ_NONE) used++;
    return used;
  endfunction

  function automatic void end_request(int inst, bit ok);
    req_state[inst] = REQ_ENDED;
    req_ok[inst] = ok;
    if (!ok) req_seed[inst] = '0;
  endfunction

  function automatic void take_done();
    int inst = dseed_dseq_done_instance;
    if (inst >= NINST || req_state[inst] != REQ_ENDED) begin
      fail($sformatf("end reported for instance %0d with no ended request", inst));
      return;
    end
    check(dseed_dseq_done_ok == req_ok[inst], $sformatf(
          "instance %0d end reported ok=%b, expected %b", inst, dseed_dseq_done_ok, req_ok[inst]));
    if (dseed_dseq_done_ok) begin
      held_t h;
      h.buf_index = dseed_dseq_done_buf;
      h.inst = inst;
      h.seed = req_seed[inst];
      foreach (held_q[i])
      if (held_q[i].buf_index == h.buf_index)
        fail($sformatf("buffer %0d given out twice", h.buf_index));
      held_q.push_back(h);
      dones_ok++;
    end else begin
      // A failed buffer is free once its end is reported, and nothing can
      // have written it again yet.
      check(dut.buf_data_q[dseed_dseq_done_buf] === '0, $sformatf(
            "buffer %0d not zero after a failure of instance %0d", dseed_dseq_done_buf, inst));
      dones_failed++;
      if (inst != KAT) expect_fail++;
    end
    req_state[inst] = REQ_NONE;
  endfunction

  function automatic void judge_beat();
    int inst = beat_prev_inst;
    bit hit = !(beat_prev_kat == 0 && inst >= NFUNC) && req_gen[inst] == beat_prev_gen;
    bit in_time = inst == KAT || cycle - 1 - req_taken[inst] <= req_timeout[inst];
    bit taken = hit && req_state[inst] == REQ_OPEN && !flr_of(inst) && in_time;
    if (hit && req_state[inst] == REQ_CANCELLED && beat_prev_last) req_state[inst] = REQ_NONE;
    if (!taken) begin
      if (!beat_prev_kat) expect_late++;
      return;
    end
    if (beat_prev_status != SEED_OK || beat_prev_last != (req_beats[inst] == 2)) begin
      end_request(inst, 0);
      return;
    end
    req_seed[inst][383-128*req_beats[inst]-:128] = beat_prev_data;
    req_beats[inst]++;
    if (beat_prev_last) end_request(inst, 1);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Ends reported now were decided before any FLR seen in this cycle
      if (dseed_dseq_done_valid) take_done();

      for (int f = 0; f < NFUNC; f++) begin
        if (flr_cleared[f]) begin
          for (int b = 0; b < NBUF; b++) begin
            if (dut.buf_inst_q[b] == f)
              check(dut.buf_data_q[b] === '0, $sformatf(
                    "buffer %0d of instance %0d not zero after its FLR", b, f));
          end
          flr_cleared[f] = 0;
        end
      end

      if (dseq_dseed_rel_valid) begin
        automatic int found = -1;
        foreach (held_q[i]) if (held_q[i].buf_index == dseq_dseed_rel_buf) found = i;
        if (found >= 0) begin
          expect_used++;
          held_q.delete(found);
        end else if (!stray_releases) begin
          fail($sformatf("bench released buffer %0d that it does not hold", dseq_dseed_rel_buf));
        end
      end

      // Requests, shown before any FLR seen in this cycle cleared their want bit
      if (seed_req_valid || dseed_dkat_req_valid) begin
        automatic int inst = dseed_dkat_req_valid ? KAT : int'(seed_req_instance);
        automatic bit gen = dseed_dkat_req_valid ? dseed_dkat_req_gen : seed_req_gen;
        automatic bit taken = dseed_dkat_req_valid || seed_req_ready;
        if (seed_req_valid && dseed_dkat_req_valid) fail("port and self-test requests together");
        if (!shown_now) begin
          if (!want_model[inst]) fail($sformatf("request for instance %0d that wants none", inst));
          want_model[inst] = 0;
          if (gen_seen[inst] && gen == last_gen[inst])
            fail($sformatf("generation bit of instance %0d did not flip", inst));
          if (!gen_seen[inst] && gen != 0)
            fail($sformatf("first request of instance %0d carries generation bit 1", inst));
          gen_seen[inst] = 1;
          last_gen[inst] = gen;
        end
        shown_cancel = shown_cancel || flr_of(inst);
        shown_now = !taken;
        if (taken) begin
          if (req_state[inst] != REQ_NONE) fail($sformatf("instance %0d has two requests", inst));
          if (buffers_in_use() >= NBUF)
            fail($sformatf("request of instance %0d sent with every buffer in use", inst));
          req_state[inst] = shown_cancel ? REQ_CANCELLED : REQ_OPEN;
          req_gen[inst] = gen;
          req_taken[inst] = cycle;
          req_timeout[inst] = dcmd_seed_timeout;
          req_beats[inst] = 0;
          req_seed[inst] = '0;
          schedule_answers(inst, gen, cycle);
          if (shown_cancel) cancels++;
          shown_cancel = 0;
        end
      end

      // An FLR drops the seeds held for f. A release in the same cycle has
      // been taken above.
      for (int f = 0; f < NFUNC; f++) begin
        if (flr_req[f]) begin
          automatic held_t kept[$];
          want_model[f] = 0;
          if (req_state[f] == REQ_OPEN) begin
            req_state[f] = REQ_CANCELLED;
            cancels++;
          end
          if (req_state[f] == REQ_ENDED) req_state[f] = REQ_NONE;
          foreach (held_q[i]) if (held_q[i].inst != f) kept.push_back(held_q[i]);
          held_q = kept;
          flr_cleared[f] = 1;
        end
      end

      if (beat_prev) judge_beat();

      for (int i = 0; i < NFUNC; i++) begin
        if (cycle - req_taken[i] == req_timeout[i] + 1) begin
          if (req_state[i] == REQ_OPEN) end_request(i, 0);
          if (req_state[i] == REQ_CANCELLED) req_state[i] = REQ_NONE;
        end
      end
      if (req_state[KAT] == REQ_OPEN && cycle > req_taken[KAT] && !dkat_busy) end_request(KAT, 0);

      if (dseq_dseed_req_valid && !flr_of(dseq_dseed_req_instance)) begin
        want_model[dseq_dseed_req_instance] = 1;
      end

      // Beats judged in the next cycle
      beat_prev = (seed_rsp_valid && seed_rsp_ready) || (dkat_dseed_valid && dkat_busy);
      beat_prev_kat = dkat_dseed_valid && dkat_busy;
      beat_prev_inst = beat_prev_kat ? KAT : seed_rsp_instance;
      beat_prev_gen = beat_prev_kat ? dkat_dseed_gen : seed_rsp_gen;
      beat_prev_data = beat_prev_kat ? dkat_dseed_data : seed_rsp_data;
      beat_prev_last = beat_prev_kat ? dkat_dseed_last : seed_rsp_last;
      beat_prev_status = beat_prev_kat ? dkat_dseed_status : seed_rsp_status;
      if (seed_rsp_valid && seed_rsp_ready) port_beats_taken++;

      if (dseed_stat_used) seen_used++;
      if (dseed_stat_fail) seen_fail++;
      if (dseed_stat_late) seen_late++;
      if (dkat_busy && seed_rsp_ready) fail("seed_rsp_ready high during the self-test");
    end
    cycle <= cycle + 1;
  end

  // SEQUENCER MODEL
  int ask_q[$];
  int release_delay_max = 5;
  bit hold_seeds;  // keep seeds instead of releasing them

  initial begin
    forever begin
      @(negedge clk);
      dseq_dseed_req_valid = 0;
      if (ask_q.size() != 0) begin
        dseq_dseed_req_valid = 1;
        dseq_dseed_req_instance = ask_q.pop_front();
      end
    end
  end

  function automatic bit holds(held_t h);
    foreach (held_q[i])
    if (held_q[i].buf_index == h.buf_index && held_q[i].inst == h.inst) return 1;
    return 0;
  endfunction

  // Reads each reported seed through the select, releases it, and checks
  // that the buffer reads zero after the release. A seed dropped by its FLR
  // is not released after the first cycle of the FLR.
  initial begin
    forever begin
      @(negedge clk);
      if (held_q.size() != 0 && !hold_seeds) begin
        automatic held_t h = held_q[0];
        dseq_dseed_sel = h.buf_index[1:0];
        #0.2;
        check(dseed_dseq_seed === h.seed, $sformatf(
              "instance %0d seed in buffer %0d is %h, expected %h",
              h.inst,
              h.buf_index,
              dseed_dseq_seed,
              h.seed
              ));
        repeat ($urandom_range(release_delay_max, 0)) @(negedge clk);
        if (holds(h)) begin
          dseq_dseed_rel_valid = 1;
          dseq_dseed_rel_buf   = h.buf_index[1:0];
          @(negedge clk);
          dseq_dseed_rel_valid = 0;
          #0.2;
          check(dseed_dseq_seed === '0, $sformatf("buffer %0d not zero after release", h.buf_index
                ));
        end
      end
    end
  end

  // TEST HELPERS
  task automatic reset_dut();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
  endtask

  task automatic ask(int inst);
    ask_q.push_back(inst);
  endtask

  function automatic bit quiet();
    bit busy = port_answers.size() != 0 || kat_answers.size() != 0 || seed_rsp_valid ||
        ask_q.size() != 0 || dseq_dseed_req_valid || held_q.size() != 0 || shown_now;
    for (int i = 0; i < NINST; i++) busy |= (req_state[i] != REQ_NONE) || want_model[i];
    return !busy;
  endfunction

  task automatic settle(int limit);
    int waited = 0;
    while (!quiet() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    check(quiet(), "bench did not settle");
    check(dseed_idle, "dseed_idle low with nothing left to do");
    check(seen_used == expect_used, $sformatf(
          "%0d used pulses, expected %0d", seen_used, expect_used));
    check(seen_fail == expect_fail, $sformatf(
          "%0d fail pulses, expected %0d", seen_fail, expect_fail));
    check(seen_late == expect_late, $sformatf(
          "%0d late pulses, expected %0d", seen_late, expect_late));
  endtask

  // The host may hold flr_req long after flr_done
  task automatic flr(int f, int hold = -1);
    int waited = 0;
    flr_req[f] = 1;
    @(negedge clk);
    while (!dseed_flr_done[f]) begin
      @(negedge clk);
      waited++;
      if (waited == 20) fail($sformatf("dseed_flr_done[%0d] did not rise", f));
    end
    if (hold < 0) hold = $urandom_range(8, 0);
    repeat (hold) begin
      @(negedge clk);
      check(dseed_flr_done[f], $sformatf("dseed_flr_done[%0d] fell during the FLR", f));
    end
    flr_req[f] = 0;
    @(negedge clk);
  endtask

  // A cancelled request may still be out, because the engine holds the next
  // one back
  function automatic bit can_ask(int inst);
    if (want_model[inst] || flr_of(inst)) return 0;
    if (req_state[inst] != REQ_NONE && req_state[inst] != REQ_CANCELLED) return 0;
    foreach (ask_q[i]) if (ask_q[i] == inst) return 0;
    foreach (held_q[i]) if (held_q[i].inst == inst) return 0;
    if (shown_now && seed_req_instance == inst) return 0;
    // A pending answer with the generation bit of the next request would match it
    foreach (port_answers[i])
    if (port_answers[i].inst == inst && port_answers[i].gen != last_gen[inst]) return 0;
    if (seed_rsp_valid && seed_rsp_instance == inst && seed_rsp_gen != last_gen[inst]) return 0;
    return 1;
  endfunction

  // TESTS
  // Seeds of many instances with random latency and back pressure; more
  // requests than buffers.
  task automatic test_basic();
    ready_pct = 60;
    for (int i = 0; i < 12; i++) ask(i * 2);
    settle(2000);
    check(dones_ok == 12, $sformatf("%0d seeds delivered, expected 12", dones_ok));
  endtask

  // EMPTY, UNHEALTHY and RESET answers fail their requests at once
  task automatic test_status();
    plan[3].push_back(ANS_EMPTY);
    plan[4].push_back(ANS_UNHEALTHY);
    plan[5].push_back(ANS_RESET);
    plan[6].push_back(ANS_OK);
    for (int i = 3; i <= 6; i++) ask(i);
    settle(2000);
    check(dones_failed == 3 && dones_ok == 1, $sformatf(
          "%0d failed and %0d ok, expected 3 and 1", dones_failed, dones_ok));
  endtask

  // An answer after the timeout arrives while the next request of the same
  // instance is out, with the other generation bit, and is dropped.
  task automatic test_late();
    int waited = 0;
    dcmd_seed_timeout = 16'd60;
    plan[7].push_back(ANS_LATE);
    plan[7].push_back(ANS_OK);
    latency_min = 40;
    latency_max = 60;
    ask(7);
    while (dones_failed == 0 && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    check(dones_failed == 1, "timed-out request not reported");
    ask(7);
    // The late answer is due 10 to 20 cycles after the timeout, before the
    // answer to the next request
    while (port_answers.size() != 2 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    while (port_answers.size() == 2 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(req_state[7] == REQ_OPEN, "next request not out when the late answer started");
    settle(2000);
    check(expect_late == 3, $sformatf("%0d late beats, expected 3", expect_late));
    check(dones_ok == 1, "seed of the next request not delivered");
  endtask

  // Answers of the wrong shape, a wrong generation bit and beats for
  // instances the port never asks for
  task automatic test_shape();
    plan[1].push_back(ANS_SHORT);
    plan[2].push_back(ANS_LONG);
    plan[8].push_back(ANS_WRONG_GEN);
    ask(1);
    ask(2);
    ask(8);
    settle(2000);
    for (int inst = 33; inst <= 40; inst += 7) begin
      answer_t a = make_answer(inst, 0, ANS_OK, cycle);
      port_answers.push_back(a);
    end
    settle(2000);
    check(dones_failed == 2 && dones_ok == 1, $sformatf(
          "%0d failed and %0d ok, expected 2 and 1", dones_failed, dones_ok));
    check(expect_late == 10, $sformatf("%0d late beats, expected 10", expect_late));
  endtask

  // FLR with a request outstanding, with a want bit waiting for a buffer,
  // and with a seed held by the sequencer that is released late or never.
  task automatic test_flr();
    dcmd_seed_timeout = 16'd400;
    latency_min = 20;
    latency_max = 40;
    plan[10].push_back(ANS_SILENT);
    plan[11].push_back(ANS_SILENT);
    plan[12].push_back(ANS_SILENT);
    plan[13].push_back(ANS_SILENT);
    for (int i = 10; i <= 13; i++) ask(i);
    ask(14);
    repeat (20) @(negedge clk);
    check(req_state[13] == REQ_OPEN && want_model[14], "four requests not out with one waiting");
    flr(14);
    flr(10);
    repeat (5) @(negedge clk);
    check(req_state[14] == REQ_NONE && !want_model[14], "want bit kept through its FLR");
    // An answer that comes after the FLR is late. The request waits for
    // the cancelled one of instance 10 to time out.
    plan[20].push_back(ANS_OK);
    ask(20);
    wait_open(20, 600);
    repeat (5) @(negedge clk);
    flr(20);
    settle(2000);
    check(dones_failed == 3, $sformatf("%0d timeouts, expected 3", dones_failed));
    // Seeds held through an FLR
    hold_seeds = 1;
    for (int i = 21; i <= 24; i++) ask(i);
    while (held_q.size() != 4) @(negedge clk);
    fork
      flr(21);
      flr(22);
    join_none
    repeat (3) @(negedge clk);
    hold_seeds = 0;
    wait (flr_req[21] == 0 && flr_req[22] == 0);
    for (int i = 25; i <= 28; i++) ask(i);
    settle(3000);
    check(dones_ok == 8, $sformatf("%0d seeds, expected 8", dones_ok));
    // FLR while the request waits in the output register
    ready_pct = 0;
    ask(15);
    while (!(seed_req_valid && seed_req_instance == 15)) @(negedge clk);
    flr(15);
    ready_pct = 100;
    settle(2000);
    check(dones_ok == 8 && dones_failed == 3,
          "end reported for a request cancelled before it was sent");
    // FLR in the cycle the last beat is judged, and in the cycle after it
    flr_at_last_beat(16, 0);
    flr_at_last_beat(17, 1);
    settle(2000);
    check(dones_ok == 8 && dones_failed == 3, "end reported for a request cancelled by its FLR");
  endtask

  task automatic wait_open(int inst, int limit);
    int waited = 0;
    while (req_state[inst] != REQ_OPEN && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(req_state[inst] == REQ_OPEN, $sformatf("request of instance %0d not sent", inst));
  endtask

  // Four requests out when one of them is cancelled by an FLR. The cancelled
  // request keeps its buffer until its answer has ended or it times out, so
  // neither another instance nor the same one sends a request before then.
  task automatic test_cancel();
    int waited = 0;
    dcmd_seed_timeout = 16'd300;
    latency_min = 100;
    latency_max = 100;
    for (int i = 2; i <= 4; i++) plan[i].push_back(ANS_SILENT);
    for (int i = 2; i <= 5; i++) ask(i);
    ask(9);
    wait_open(5, 50);
    repeat (2) @(negedge clk);
    check(req_state[2] == REQ_OPEN && want_model[9], "four requests not out with one waiting");
    latency_min = 1;
    latency_max = 20;
    flr(5);
    check(req_state[5] == REQ_CANCELLED, "cancelled request no longer outstanding");
    ask(5);
    repeat (40) @(negedge clk);
    check(want_model[5] && want_model[9], "request sent while the cancelled one is out");
    while (req_state[5] == REQ_CANCELLED && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(req_state[5] != REQ_CANCELLED, "cancelled request not ended by its answer");
    waited = 0;
    while (req_state[5] != REQ_OPEN && req_state[9] != REQ_OPEN && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(req_state[5] == REQ_OPEN || req_state[9] == REQ_OPEN, "freed buffer not used");
    settle(2000);
    check(dones_ok == 2 && dones_failed == 3, $sformatf(
          "%0d ok and %0d failed, expected 2 and 3", dones_ok, dones_failed));
    check(expect_late == 3, $sformatf("%0d late beats, expected 3", expect_late));

    // Ended by its timeout
    dcmd_seed_timeout = 16'd150;
    plan[6].push_back(ANS_SILENT);
    ask(6);
    wait_open(6, 50);
    flr(6);
    ask(6);
    repeat (100) @(negedge clk);
    check(req_state[6] == REQ_CANCELLED && want_model[6],
          "request sent before the cancelled one timed out");
    settle(1000);
    check(dones_ok == 3, $sformatf("%0d seeds, expected 3", dones_ok));

    // Cancelled while in the output register, and asked for again at once
    ready_pct = 0;
    waited = 0;
    ask(7);
    while (!(seed_req_valid && seed_req_instance == 7) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    flr(7);
    ask(7);
    repeat (20) @(negedge clk);
    check(want_model[7] && !(req_state[7] inside {REQ_OPEN, REQ_ENDED}),
          "request sent while the cancelled one waits");
    ready_pct = 100;
    settle(1000);
    check(dones_ok == 4 && dones_failed == 3, $sformatf(
          "%0d ok and %0d failed, expected 4 and 3", dones_ok, dones_failed));
    check(expect_late == 6, $sformatf("%0d late beats, expected 6", expect_late));
  endtask

  function automatic bit held_buffer(int b);
    if (dseed_dseq_done_valid && dseed_dseq_done_ok && dseed_dseq_done_buf == b) return 1;
    foreach (held_q[i]) if (held_q[i].buf_index == b) return 1;
    return 0;
  endfunction

  // Seeds held by the sequencer when their FLRs come are dropped at once, so
  // FLRs that the host keeps up do not hold back other instances' seeds.
  task automatic test_held_flr();
    int waited = 0;
    int used;
    int b;
    hold_seeds = 1;
    for (int i = 21; i <= 24; i++) ask(i);
    while (held_q.size() != 4 && waited < 500) begin
      @(negedge clk);
      waited++;
    end
    check(held_q.size() == 4, "four seeds not held");
    for (int i = 21; i <= 24; i++) begin
      fork
        automatic int f = i;
        flr(f, 300);
      join_none
    end
    repeat (2) @(negedge clk);
    hold_seeds = 0;
    for (int i = 25; i <= 28; i++) ask(i);
    waited = 0;
    while (dones_ok != 8 && waited < 150) begin
      @(negedge clk);
      waited++;
    end
    check(dones_ok == 8 && flr_req[24:21] == 4'hf, $sformatf(
          "%0d seeds while the FLRs were held, expected 8", dones_ok));
    wait (flr_req == '0);
    settle(1000);
    check(expect_used == 4, $sformatf("%0d seeds released, expected 4", expect_used));

    // A release in the first cycle of the FLR
    hold_seeds = 1;
    ask(29);
    waited = 0;
    while (held_q.size() != 1 && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(held_q.size() == 1, "seed of instance 29 not held");
    b = held_q[0].buf_index;
    used = seen_used;
    fork
      flr(29);
      begin
        dseq_dseed_rel_valid = 1;
        dseq_dseed_rel_buf   = b[1:0];
        @(negedge clk);
        dseq_dseed_rel_valid = 0;
      end
    join
    check(seen_used == used + 1, "release in the FLR cycle not counted once");

    // Releases of buffers that are free or belong to requests still open
    // change nothing, and the seeds are delivered intact.
    $assertoff(0, dut.u_cm_dseed_chk.a_release_held);
    stray_releases = 1;
    used = seen_used;
    latency_min = 20;
    latency_max = 40;
    for (int i = 30; i <= 32; i++) ask(i);
    repeat (150) begin
      @(negedge clk);
      b = $urandom_range(NBUF - 1, 0);
      if (!held_buffer(b)) begin
        dseq_dseed_rel_valid = 1;
        dseq_dseed_rel_buf   = b[1:0];
        @(negedge clk);
        dseq_dseed_rel_valid = 0;
      end
    end
    check(held_q.size() == 3 && seen_used == used,
          "a release of a buffer without a seed took effect");
    stray_releases = 0;
    $asserton(0, dut.u_cm_dseed_chk.a_release_held);
    hold_seeds = 0;
    settle(1000);
    check(dones_ok == 12, $sformatf("%0d seeds, expected 12", dones_ok));
  endtask

  task automatic flr_at_last_beat(int f, int delay);
    ready_pct = 100;
    ask(f);
    while (!(seed_rsp_valid && seed_rsp_ready && seed_rsp_last && seed_rsp_instance == f)) begin
      @(negedge clk);
    end
    @(negedge clk);
    repeat (delay) @(negedge clk);
    flr(f);
  endtask

  // Requests of the self-test instance go to the self-test and its answers
  // come back from it
  task automatic test_kat();
    dkat_busy = 1;
    plan[KAT].push_back(ANS_OK);
    plan[KAT].push_back(ANS_WRONG_GEN);
    plan[KAT].push_back(ANS_UNHEALTHY);
    repeat (3) begin
      ask(KAT);
      settle(500);
    end
    check(dones_ok == 2 && dones_failed == 1, $sformatf(
          "%0d ok and %0d failed, expected 2 and 1", dones_ok, dones_failed));

    // No timeout applies, however small SEED_TIMEOUT is
    dcmd_seed_timeout = 16'd0;
    latency_min = 2;
    latency_max = 8;
    repeat (3) begin
      ask(KAT);
      settle(500);
    end
    check(dones_ok == 5 && dones_failed == 1, $sformatf(
          "%0d ok and %0d failed, expected 5 and 1", dones_ok, dones_failed));

    // A request still open when the self-test stops fails
    plan[KAT].push_back(ANS_SILENT);
    ask(KAT);
    repeat (40) @(negedge clk);
    check(req_state[KAT] == REQ_OPEN && dones_failed == 1, "self-test request timed out");
    dkat_busy = 0;
    settle(500);
    check(dones_ok == 5 && dones_failed == 2, $sformatf(
          "%0d ok and %0d failed, expected 5 and 2", dones_ok, dones_failed));
    check(seen_fail == 0 && seen_late == 0, "self-test counted in the statistics");
  endtask

  // Random mix of answers, timeouts, back pressure and FLRs
  task automatic test_random();
    int flr_left = 40;
    ready_pct = 70;
    dcmd_seed_timeout = 16'd80;
    latency_max = 60;
    repeat (20000) begin
      @(negedge clk);
      if ($urandom_range(99, 0) < 15) begin
        automatic int inst = $urandom_range(NFUNC - 1, 0);
        if (can_ask(inst)) begin
          automatic int roll = $urandom_range(99, 0);
          plan[inst].delete();
          plan[inst].push_back(
              roll < 60 ? ANS_OK : roll < 65 ? ANS_EMPTY :
                               roll < 70 ? ANS_UNHEALTHY : roll < 75 ? ANS_RESET :
                               roll < 80 ? ANS_SILENT : roll < 85 ? ANS_LATE :
                               roll < 90 ? ANS_SHORT : roll < 95 ? ANS_LONG : ANS_WRONG_GEN);
          ask(inst);
        end
      end
      if (flr_left != 0 && $urandom_range(999, 0) < 5) begin
        automatic int f = $urandom_range(NFUNC - 1, 0);
        automatic int open_now[$];
        // Half the FLRs hit an instance with a request out
        for (int i = 0; i < NFUNC; i++) if (req_state[i] == REQ_OPEN) open_now.push_back(i);
        if (open_now.size() != 0 && $urandom_range(1, 0) == 1) begin
          open_now.shuffle();
          f = open_now[0];
        end
        if (!flr_req[f]) begin
          flr_left--;
          fork
            flr(f);
          join_none
        end
      end
    end
    wait (flr_req == '0);
    settle(5000);
    check(dones_ok > 100, $sformatf("only %0d seeds delivered", dones_ok));
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    reset_dut();
    case (test_name)
      "basic": test_basic();
      "status": test_status();
      "late": test_late();
      "shape": test_shape();
      "flr": test_flr();
      "cancel": test_cancel();
      "held_flr": test_held_flr();
      "kat": test_kat();
      "random": test_random();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(negedge clk);
    if (checks == 0) fail("no checks made");
    $display(
        "tb_dseed %s: %0d checks, %0d seeds, %0d failed, %0d cancelled, %0d late beats, %0d errors",
        test_name, checks, dones_ok, dones_failed, cancels, seen_late, errors);
    if (errors != 0) $fatal(1, "tb_dseed %s failed", test_name);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, WATCHDOG);
  end

endmodule
