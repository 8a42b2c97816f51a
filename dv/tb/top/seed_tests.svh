  // SEED PORT
  `include "paths.svh"

  // The agent is made only for the seed tests, because a new object draws on
  // the random stream of the thread that makes it, and the other tests keep
  // their streams
  task automatic start_seeds();
    seeds = new(vif, ref_model, ctrl);
    seeds_on = 1;
    seeds.run();
  endtask

  task automatic seed_now(int f, output cm_seed_req r, input int timeout = 2200);
    r = seeds.request(f);
    seeds.wait_answer(r, timeout);
  endtask

  function automatic string status_name(bit [1:0] status);
    case (status)
      CM_SEED_OK: return "OK";
      CM_SEED_EMPTY: return "EMPTY";
      CM_SEED_UNHEALTHY: return "UNHEALTHY";
      default: return "RESET";
    endcase
  endfunction

  function automatic void check_status(cm_seed_req r, bit [1:0] status);
    check(r.done && r.status == status, $sformatf(
          "%s: %s, expected %s", r.describe(), r.done ? status_name(r.status) : "no answer",
          status_name(status)));
  endfunction

  task automatic all_sources(int valid_pct);
    for (int s = 0; s < CM_NSRC; s++) begin
      noise.source[s].valid_pct = valid_pct;
      noise.source[s].one_permille = 500;
      noise.source[s].burst_permille = 0;
      noise.source[s].stuck = -1;
    end
  endtask

  task automatic wait_all_healthy(int timeout);
    for (int s = 0; s < CM_NSRC; s++) wait_source_healthy(s, timeout);
  endtask

  task automatic seed_idle(int timeout);
    longint start = vif.cycle;
    while (!seeds.idle() && vif.cycle < start + timeout) @(posedge clk);
    check(seeds.idle(), "seed requests still open");
  endtask

  // A netlist has no path to the pool SRAM, so the gate-level runs, which
  // compile this bench, leave the fault out.
  task automatic pool_flip(int f, int word, bit [CM_ECC_W-1:0] mask);
    int addr = (f % CM_BANK_FUNCS) * CM_POOL_WORDS + word;
`ifdef CM_NETLIST
    check(0, "no path to the pool SRAM in a netlist");
`else
    case (f / CM_BANK_FUNCS)
      0: `CM_PATH_POOL_WORD(0, addr) ^= mask;
      1: `CM_PATH_POOL_WORD(1, addr) ^= mask;
      2: `CM_PATH_POOL_WORD(2, addr) ^= mask;
      3: `CM_PATH_POOL_WORD(3, addr) ^= mask;
      4: `CM_PATH_POOL_WORD(4, addr) ^= mask;
      5: `CM_PATH_POOL_WORD(5, addr) ^= mask;
      6: `CM_PATH_POOL_WORD(6, addr) ^= mask;
      7: `CM_PATH_POOL_WORD(7, addr) ^= mask;
      default: `CM_PATH_POOL_WORD(8, addr) ^= mask;
    endcase
`endif
  endtask

  // Window reads of 2 DW now and then, so the PF's pool also gives single words
  task automatic trickle_reads(int f, longint stop_cycle);
    cm_req r;
    while (vif.cycle < stop_cycle) begin
      guest[f].window_read($urandom_range(3, 2), r);
      repeat ($urandom_range(900, 300)) @(posedge clk);
    end
  endtask

  // One source at full rate gives a digest every 1,024 cycles, too slow for
  // two digests within one deadline, so the engine's retry takes the seed the
  // seed-wanted flag has gathered. Only EMPTY may come before the OK.
  task automatic seed_until_ok(int f, output cm_seed_req r, input int tries = 3);
    for (int k = 0; k < tries; k++) begin
      seed_now(f, r);
      if (r.status != CM_SEED_EMPTY) break;
    end
    check_status(r, CM_SEED_OK);
  endtask

  // Seeds back to back for one function, each answer OK
  task automatic seed_loop(int f, int count, int gap_max);
    for (int k = 0; k < count; k++) begin
      cm_seed_req r;
      seed_now(f, r);
      check_status(r, CM_SEED_OK);
      repeat ($urandom_range(gap_max)) @(posedge clk);
    end
  endtask

  // Seeds of the PF among its window reads and of VF 3 alone, taking turns,
  // with the answer port stalled at random; then a VF that does not exist and
  // an instance above 32. The PF's cap of 2 blocks is raised to 4 while a
  // seed waits, or reads of single words would hold its pool below 16 words.
  task automatic test_seed_basic();
    cm_seed_req r;
    int count = 8;
    void'($value$plusargs("SEEDS=%d", count));
    set_sideband(1, 8, 16'h3300, 16'h0001, 16'h0001);
    all_sources(100);
    ctrl.tx_ready_pct = 90;
    start_env();
    start_seeds();
    seeds.ready_pct = 70;
    apply_reset(20);
    guest[0].reg_write(CM_POOL_CFG, (32'(CM_CAP_MIN) << CM_POOL_CFG_CAP_LO) | 32'd8);
    wait_all_healthy(20000);
    ref_model.seed_health = SEED_HEALTH_UP;

    fork
      trickle_reads(0, vif.cycle + 2000 * count);
      for (int k = 0; k < count; k++) begin
        seed_loop(0, 1, 300);
        seed_loop(3, 1, 300);
      end
    join

    seed_now(20, r);
    check_status(r, CM_SEED_RESET);
    seed_now(40, r);
    check_status(r, CM_SEED_RESET);
    seed_idle(3000);
    quiescent_checks(0, 8);
    $display("seed_basic: %0d OK seeds, slowest answer %0d cycles", seeds.status_count[CM_SEED_OK],
             seeds.latency_max[CM_SEED_OK]);
  endtask

  // One request on an empty pool, then one from every function at once on
  // empty pools, most of which meet their deadline. Their seed-wanted flags
  // fill every pool to 16 words, and a third wave is served one seed at a
  // time. Every answer comes within the bound.
  task automatic seed_wave(string name, output int ok, output longint slowest);
    cm_seed_req wave[$];
    ok = 0;
    slowest = 0;
    for (int f = 0; f < CM_NFUNC; f++) wave.push_back(seeds.request(f));
    foreach (wave[i]) seeds.wait_answer(wave[i], 2200);
    foreach (wave[i]) begin
      ok += wave[i].status == CM_SEED_OK;
      if (wave[i].answered - wave[i].accepted > slowest)
        slowest = wave[i].answered - wave[i].accepted;
    end
    $display("seed_bound: %s: %0d OK of %0d, slowest answer %0d cycles (bound 2000)", name, ok,
             wave.size(), slowest);
  endtask

  task automatic test_seed_bound();
    cm_seed_req r;
    int ok;
    int full = 0;
    longint slowest;
    longint start;
    bit [31:0] value;
    longint arrival;
    set_sideband(1, CM_NVF, 16'h3400, 16'h0001, 16'h0001);
    all_sources(100);
    start_env();
    start_seeds();
    apply_reset(20);
    wait_all_healthy(20000);
    ref_model.seed_health = SEED_HEALTH_UP;

    seed_now(9, r);
    check(r.done, "seed on an empty pool not answered");
    $display("seed_bound: VF 9 alone on an empty pool answered %s after %0d cycles",
             status_name(r.status), r.answered - r.accepted);

    seed_wave("every function on empty pools", ok, slowest);
    check(ok < CM_NFUNC, "every request of the first wave served, so no deadline was met");

    start = vif.cycle;
    while (full < CM_NFUNC && vif.cycle < start + 60000) begin
      full = 0;
      for (int f = 0; f < CM_NFUNC; f++) begin
        read_register(f, CM_FN_LEVEL, value, arrival);
        full += value[CM_LEVEL_W-1:0] >= CM_SEED_TAKE_WORDS;
      end
    end
    check(full == CM_NFUNC, $sformatf("%0d pools hold 16 words after the wave", full));
    $display("seed_bound: every pool holds 16 words %0d cycles after the wave", vif.cycle - start);

    seed_wave("every function on full pools", ok, slowest);
    check(ok == CM_NFUNC, $sformatf("%0d of %0d seeds served from full pools", ok, CM_NFUNC));
    seed_idle(3000);
    quiescent_checks(0, CM_NVF);
  endtask

  // A request held while its source is healthy gets EMPTY at its deadline once
  // the source fails; with no source healthy requests are UNHEALTHY at once
  task automatic test_seed_failed();
    cm_seed_req r;
    cm_req reg_r;
    bit [31:0] states;
    set_sideband(1, CM_NVF, 16'h3500, 16'h0001, 16'h0001);
    all_sources(0);
    noise.source[0].valid_pct = 100;
    ref_model.pools_empty = 1;
    start_env();
    start_seeds();
    apply_reset(20);
    wait_source_healthy(0, 12000);

    // The window after startup fails before it ends, so no digest is made
    ref_model.seed_health = SEED_HEALTH_ANY;
    r = seeds.request(7);
    while (r.accepted < 0) @(posedge clk);
    noise.source[0].stuck = 1;
    seeds.wait_answer(r, 2200);
    check_status(r, CM_SEED_EMPTY);
    check(r.answered - r.accepted >= CM_SEED_DEADLINE, $sformatf(
          "EMPTY %0d cycles after the request, before the deadline", r.answered - r.accepted));
    $display("seed_failed: held request answered EMPTY after %0d cycles", r.answered - r.accepted);

    guest[0].reg_read(CM_SRC_STATE, 1, reg_r);
    wait_done(reg_r, 2000);
    states = reg_r.first_dw;
    check(states[1:0] != CM_SRC_HEALTHY, $sformatf("source 0 still healthy, SRC_STATE %h", states));
    ref_model.seed_health = SEED_HEALTH_DOWN;
    seed_now(7, r);
    check_status(r, CM_SEED_UNHEALTHY);
    seed_now(0, r);
    check_status(r, CM_SEED_UNHEALTHY);
    $display("seed_failed: SRC_STATE %h, later requests UNHEALTHY after %0d cycles", states,
             r.answered - r.accepted);
    seed_idle(3000);
    quiescent_checks(0, 8);
  endtask

  // A weight-1 VF seeds while every other VF reads at weight 4. Its first
  // request runs out of time, and its retry is served at once once the
  // seed-wanted flag has drawn 16 words into its pool.
  task automatic test_seed_wanted();
    cm_seed_req r;
    int f = 1;
    int level = 0;
    longint empty_at;
    longint full_at;
    bit [31:0] value;
    longint arrival;
    set_sideband(1, CM_NVF, 16'h3600, 16'h0001, 16'h0001);
    perf_setup();
    start_env();
    start_seeds();
    apply_reset(20);
    set_weight(f, 1);
    for (int g = 2; g <= CM_NVF; g++) set_weight(g, 4);
    wait_all_healthy(20000);
    ref_model.seed_health = SEED_HEALTH_UP;
    for (int g = 2; g <= CM_NVF; g++) start_reading(g);
    repeat (3000) @(posedge clk);

    seed_now(f, r);
    check_status(r, CM_SEED_EMPTY);
    empty_at = vif.cycle;
    while (level < CM_SEED_TAKE_WORDS && vif.cycle < empty_at + 200000) begin
      read_register(f, CM_FN_LEVEL, value, arrival);
      level = value[CM_LEVEL_W-1:0];
      if (level < CM_SEED_TAKE_WORDS) repeat (500) @(posedge clk);
    end
    full_at = vif.cycle;
    check(level >= CM_SEED_TAKE_WORDS, $sformatf(
          "VF %0d pool at %0d words %0d cycles after its EMPTY", f, level, full_at - empty_at));
    seed_now(f, r);
    check_status(r, CM_SEED_OK);
    check(r.answered - r.accepted <= 64, $sformatf(
          "retry with %0d words in the pool answered after %0d cycles", level,
          r.answered - r.accepted));
    $display(
        "seed_wanted: EMPTY at the deadline, 16 words in the pool %0d cycles later, retry answered %s after %0d cycles",
        full_at - empty_at, status_name(r.status), r.answered - r.accepted);
    stop_all_reading(6000);
    seed_idle(3000);
    quiescent_checks(0, CM_NVF);
  endtask

  // A ring VF at cap 2 and its own seeds, the one after the other
  task automatic test_seed_ring();
    int f = 5;
    int seeded = 0;
    longint stop;
    longint last_entry;
    longint longest = 0;
    longint seen;
    cm_ring_guest ring;
    set_sideband(1, CM_NVF, 16'h3700, 16'h0001, 16'h0001);
    all_sources(100);
    start_env();
    start_seeds();
    apply_reset(20);
    guest[0].reg_write(CM_POOL_CFG + 16'(4 * f), (32'(CM_CAP_MIN) << CM_POOL_CFG_CAP_LO) | 32'd8);
    wait_all_healthy(20000);
    ref_model.seed_health = SEED_HEALTH_UP;
    ring = new(guest[f], ctrl.host_mem);
    ring.setup(8, 0);
    ring.enable();
    stop = vif.cycle + 60000;
    last_entry = vif.cycle;
    fork
      ring.run(stop);
      while (vif.cycle < stop) begin
        cm_seed_req r;
        seed_now(f, r);
        check_status(r, CM_SEED_OK);
        seeded++;
        repeat ($urandom_range(3000, 1000)) @(posedge clk);
      end
      while (vif.cycle < stop) begin
        seen = ctrl.host_mem.ring[f].entries;
        @(posedge clk);
        if (ctrl.host_mem.ring[f].entries != seen) last_entry = vif.cycle;
        if (vif.cycle - last_entry > longest) longest = vif.cycle - last_entry;
      end
    join
    ring.running = 0;
    $display("seed_ring: VF %0d %0d ring entries and %0d seeds, longest gap between entries %0d cycles",
             f, ctrl.host_mem.ring[f].entries, seeded, longest);
    check(ctrl.host_mem.ring[f].entries >= 20, $sformatf(
          "ring wrote %0d entries beside the seeds", ctrl.host_mem.ring[f].entries));
    check(seeded >= 15, $sformatf("%0d seeds beside the ring", seeded));
    check(longest < 8000, $sformatf("ring stalled for %0d cycles", longest));
    seed_idle(3000);
    ring.disable_ring();
    quiescent_checks(0, 8);
  endtask

  task automatic flr_start(int f);
    ref_model.flr_begin(f);
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic flr_finish(int f);
    longint start = vif.cycle;
    while (!vif.flr_done[f] && vif.cycle < start + 5000) @(posedge clk);
    check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
    vif.flr_req[f] <= 1'b0;
    repeat (2) @(posedge clk);
    ref_model.flr_end(f);
    repeat (20) @(posedge clk);
  endtask

  // Waiting requests meet an FLR of their VF and of the PF, and a request
  // arrives during an FLR
  task automatic test_seed_flr();
    cm_seed_req r;
    cm_seed_req during;
    cm_seed_req vf_r;
    longint raised;
    set_sideband(1, CM_NVF, 16'h3800, 16'h0001, 16'h0001);
    all_sources(0);
    noise.source[0].valid_pct = 15;
    start_env();
    start_seeds();
    apply_reset(20);
    wait_source_healthy(0, 60000);
    ref_model.seed_health = SEED_HEALTH_UP;

    r = seeds.request(6);
    repeat (100) @(posedge clk);
    check(!r.done, "request answered before the FLR, so nothing was tested");
    flr_start(6);
    raised = vif.cycle;
    repeat (30) @(posedge clk);
    during = seeds.request(6);
    seeds.wait_answer(r, 200);
    check_status(r, CM_SEED_RESET);
    $display("seed_flr: waiting request answered RESET %0d cycles after flr_req", r.answered - raised);
    check(r.answered - raised <= 64, $sformatf("RESET %0d cycles after flr_req", r.answered - raised));
    seeds.wait_answer(during, 200);
    check_status(during, CM_SEED_RESET);
    flr_finish(6);

    // PF FLR resets every VF
    vf_r = seeds.request(8);
    r = seeds.request(0);
    repeat (100) @(posedge clk);
    check(!vf_r.done && !r.done, "requests answered before the PF FLR, so nothing was tested");
    flr_start(0);
    raised = vif.cycle;
    seeds.wait_answer(vf_r, 200);
    seeds.wait_answer(r, 200);
    check_status(vf_r, CM_SEED_RESET);
    check_status(r, CM_SEED_RESET);
    flr_finish(0);

    // Seeds work again after the FLR
    noise.source[0].valid_pct = 100;
    seed_until_ok(6, r);
    seed_idle(3000);
    quiescent_checks(0, 8);
  endtask

  // A second request of a function that holds one is EMPTY at once, with its
  // own generation bit, and the held one goes on
  task automatic test_seed_second();
    cm_seed_req first;
    cm_seed_req second;
    cm_seed_req third;
    set_sideband(1, CM_NVF, 16'h3900, 16'h0001, 16'h0001);
    all_sources(0);
    noise.source[0].valid_pct = 20;
    start_env();
    start_seeds();
    apply_reset(20);
    wait_source_healthy(0, 60000);
    ref_model.seed_health = SEED_HEALTH_UP;

    first = seeds.request(4);
    repeat (50) @(posedge clk);
    check(!first.done, "first request answered at once, so nothing was tested");
    second = seeds.request(4);
    seeds.wait_answer(second, 100);
    check_status(second, CM_SEED_EMPTY);
    check(second.gen != first.gen, "both requests carried the same generation bit");
    check(!first.done, "first request answered with the second");
    $display("seed_second: second request EMPTY after %0d cycles, gen %0d",
             second.answered - second.accepted, second.gen);
    seeds.wait_answer(first, 2200);
    check(first.done, "held request never answered");
    $display("seed_second: held request answered %s after %0d cycles", status_name(first.status),
             first.answered - first.accepted);

    noise.source[0].valid_pct = 100;
    seed_until_ok(4, third);
    seed_idle(3000);
    quiescent_checks(0, 8);
  endtask

  // Two flipped bits in a word of the two digests a seed is about to take.
  // With one source the second digest comes 1,024 cycles after the first, so
  // the seed over the flipped word is either the first request, or, when that
  // one meets its deadline first, the retry once the pool holds 16 words.
  task automatic test_seed_ded();
    cm_seed_req r;
    cm_req reg_r;
    int f = 13;
    int level = 0;
    bit [31:0] value;
    longint arrival;
    longint start;
    set_sideband(1, CM_NVF, 16'h3A00, 16'h0001, 16'h0001);
    all_sources(0);
    noise.source[0].valid_pct = 100;
    ctrl.expect_internal(f, CM_ERR_CORR_INT, 1);
    ref_model.ded_expected[f] = 1;
    ref_model.seed_ded[f] = 1;
    start_env();
    start_seeds();
    apply_reset(20);
    wait_source_healthy(0, 12000);
    ref_model.seed_health = SEED_HEALTH_UP;

    r = seeds.request(f);
    start = vif.cycle;
    while (level < CM_DIGEST_WORDS && vif.cycle < start + 5000) begin
      read_register(f, CM_FN_LEVEL, value, arrival);
      level = value[CM_LEVEL_W-1:0];
    end
    check(level == CM_DIGEST_WORDS, $sformatf("VF %0d level %0d, not one digest", f, level));
    pool_flip(f, 3, 39'h00_0400_0001);
    seeds.wait_answer(r, 2200);
    check_status(r, CM_SEED_EMPTY);
    if (r.answered - r.accepted >= CM_SEED_DEADLINE) begin
      $display("seed_ded: first request EMPTY at its deadline, after %0d cycles",
               r.answered - r.accepted);
      start = vif.cycle;
      while (level < CM_SEED_TAKE_WORDS && vif.cycle < start + 5000) begin
        read_register(f, CM_FN_LEVEL, value, arrival);
        level = value[CM_LEVEL_W-1:0];
      end
      seed_now(f, r);
      check_status(r, CM_SEED_EMPTY);
    end
    check(r.answered - r.accepted < CM_SEED_DEADLINE, $sformatf(
          "EMPTY after %0d cycles, at the deadline rather than for the double error",
          r.answered - r.accepted));
    $display("seed_ded: seed over a double error answered EMPTY after %0d cycles",
             r.answered - r.accepted);

    seed_until_ok(f, r);
    guest[f].reg_read(CM_FN_DED, 1, reg_r);
    wait_done(reg_r, 2000);
    check(reg_r.first_dw == 1, $sformatf("FN_DED %0d after one double error", reg_r.first_dw));
    seed_idle(3000);
    quiescent_checks(0, 16);
  endtask

  // Every function demands: the PF and VFs 1 to 30 hold window reads, and
  // VFs 31 and 32 ask for seeds. Output is window bytes and seed bytes.
  task automatic test_seed_throughput();
    longint window = PERF_WINDOW;
    longint start;
    longint stop;
    longint bytes[CM_NFUNC];
    longint window_total = 0;
    longint seed_total = 0;
    int seed_vfs[2] = '{31, 32};
    int seeded = 0;
    real bits_per_cycle;

    void'($value$plusargs("WINDOW=%d", window));
    set_sideband(1, CM_NVF, 16'h3B00, 16'h0004, 16'h0001);
    perf_setup();
    start_env();
    start_seeds();
    apply_reset(20);
    ref_model.seed_health = SEED_HEALTH_ANY;
    start = vif.cycle - 1;
    stop  = start + window;
    for (int f = 0; f < CM_NFUNC - $size(seed_vfs); f++) start_reading(f);
    foreach (seed_vfs[i]) begin
      fork
        automatic int g = seed_vfs[i];
        while (vif.cycle < stop) begin
          cm_seed_req r = seeds.request(g);
          seeds.wait_answer(r, 2200);
          repeat ($urandom_range(400, 100)) @(posedge clk);
        end
      join_none
    end
    while (vif.cycle < stop) @(posedge clk);
    stop_all_reading(6000);
    seed_idle(3000);

    delivered(start, stop, bytes);
    foreach (bytes[f]) window_total += bytes[f];
    foreach (seeds.answered[i]) begin
      cm_seed_req r = seeds.answered[i];
      if (r.status == CM_SEED_OK && r.answered >= start && r.answered < stop) begin
        seed_total += 4 * r.words.size();
        seeded++;
      end
    end
    bits_per_cycle = 8.0 * (window_total + seed_total) / window;
    $display(
        "seed_throughput: %0d window bytes and %0d seed bytes (%0d seeds) in %0d cycles from reset, %0.4f bits per cycle (target 0.95)",
        window_total, seed_total, seeded, window, bits_per_cycle);
    $display("seed_throughput: %0d requests, %0d EMPTY, %0d UNHEALTHY", seeds.requests,
             seeds.status_count[CM_SEED_EMPTY], seeds.status_count[CM_SEED_UNHEALTHY]);
    check(bits_per_cycle >= 0.95, $sformatf(
          "output %0.4f bits per cycle with seeds, below 0.95", bits_per_cycle));
    check(seeded >= 10, $sformatf("only %0d seeds delivered", seeded));
  endtask

  // A function that holds a request is offered more of its requests back to
  // back. Each is refused EMPTY, and its refusal waits for the port, behind
  // seed_rsp_ready held low or behind the three beats of another function's
  // OK answer. The port must take no request from the take until the
  // refusal's beat has been taken.
  localparam int REFUSAL_BURST = 3;
  localparam int REFUSAL_SEEDS = 5;  // OK answers of the other function

  bit watch_req_ready;
  bit req_ready_at[longint];  // cycles with seed_req_ready high

  always @(posedge clk)
    if (watch_req_ready && vif.rst_n === 1'b1 && vif.seed_req_ready) req_ready_at[vif.cycle] = 1;

  // Every request of a burst carries the generation bit that the held request
  // does not, so that the agent tells their answers apart
  task automatic refusal_burst(int f, cm_seed_req held, ref cm_seed_req burst[$]);
    burst.delete();
    for (int k = 0; k < REFUSAL_BURST; k++) begin
      cm_seed_req r = seeds.request(f);
      r.gen = !held.gen;
      burst.push_back(r);
    end
    seeds.gen[f] = !held.gen;
  endtask

  task automatic wait_taken(cm_seed_req r, string what);
    longint start = vif.cycle;
    while (r.accepted < 0 && vif.cycle < start + 200) @(negedge clk);
    check(r.accepted >= 0, $sformatf("%s: %s not taken within 200 cycles", what, r.describe()));
  endtask

  // seed_req_ready is low in the cycle after a take, and after a refused
  // request until the cycle in which the port takes its refusal's beat
  function automatic void check_port_rule(cm_seed_req r, cm_seed_req next, string what);
    longint last;
    if (r.accepted < 0 || !r.done) return;
    last = r.held ? r.accepted + 1 : r.answered - 1;
    for (longint c = r.accepted + 1; c <= last; c++) begin
      if (!req_ready_at.exists(c)) continue;
      if (r.held)
        check(0, $sformatf("%s: seed_req_ready high in cycle %0d, the cycle after %s", what, c,
                           r.describe()));
      else if (next != null && next.accepted > r.accepted && next.accepted <= last)
        check(0, $sformatf(
              "%s: request gen %0d of function %0d taken at cycle %0d, while the refusal of the one taken at %0d waited until %0d",
              what, next.gen, next.func, next.accepted, r.accepted, r.answered));
      else
        check(0, $sformatf(
              "%s: seed_req_ready high in cycle %0d after %s, whose refusal the port took at %0d",
              what, c, r.describe(), r.answered));
      return;
    end
  endfunction

  function automatic void judge_burst(cm_seed_req burst[$], cm_seed_req held, string what);
    foreach (burst[i]) begin
      check_status(burst[i], CM_SEED_EMPTY);
      check_port_rule(burst[i], i + 1 < burst.size() ? burst[i+1] : null, what);
    end
    check(!held.done, $sformatf("%s: the held request was answered during the burst", what));
    $display("%s: requests taken at %0d, %0d and %0d, their refusals at %0d, %0d and %0d", what,
             burst[0].accepted, burst[1].accepted, burst[2].accepted, burst[0].answered,
             burst[1].answered, burst[2].answered);
  endfunction

  // The refusal is due while seed_rsp_ready is low
  task automatic refusal_stalled(int a, cm_seed_req held, int stall);
    cm_seed_req burst[$];
    string what = $sformatf(
        "seed_refusal_wait, seed_rsp_ready low for %0d cycle%s after the take",
        stall + 1,
        stall == 0 ? "" : "s"
    );
    seeds.ready_pct = 0;
    repeat (2) @(negedge clk);
    refusal_burst(a, held, burst);
    wait_taken(burst[0], what);
    repeat (stall) @(negedge clk);
    seeds.ready_pct = 100;
    foreach (burst[i]) seeds.wait_answer(burst[i], 200);
    judge_burst(burst, held, what);
  endtask

  // The refusal is due while another function's OK answer waits on the port,
  // whose beats go from the given number of cycles after the take
  task automatic refusal_behind_ok(int a, int b, cm_seed_req held, int delay);
    cm_seed_req burst[$];
    cm_seed_req ok;
    longint start;
    longint shown;
    string what = $sformatf(
        "seed_refusal_wait, behind an OK answer sent from the %0d%s cycle after the take",
        delay + 2,
        delay == 0 ? "nd" : delay == 1 ? "rd" : "th"
    );
    seeds.ready_pct = 0;
    repeat (2) @(negedge clk);
    ok = seeds.request(b);
    start = vif.cycle;
    while (!(vif.seed_rsp_valid && vif.seed_rsp_instance == 6'(b)) && vif.cycle < start + 200)
      @(negedge clk);
    shown = vif.cycle;
    check(vif.seed_rsp_valid && vif.seed_rsp_instance == 6'(b) &&
              vif.seed_rsp_status == CM_SEED_OK, $sformatf(
          "%s: case not reached, no OK answer of function %0d on the port", what, b));
    refusal_burst(a, held, burst);
    wait_taken(burst[0], what);
    repeat (delay) @(negedge clk);
    seeds.ready_pct = 100;
    seeds.wait_answer(ok, 200);
    foreach (burst[i]) seeds.wait_answer(burst[i], 200);
    check_status(ok, CM_SEED_OK);
    check_port_rule(ok, burst[0], what);
    judge_burst(burst, held, what);
    check(ok.answered > burst[0].accepted + 1, $sformatf(
          "%s: case not reached, the OK answer left at %0d before the refusal was due", what,
          ok.answered));
    $display("%s: OK answer of function %0d on the port from %0d, its last beat at %0d", what, b,
             shown, ok.answered);
  endtask

  // The same with seed_rsp_ready high, the OK request taken just ahead of the burst
  task automatic refusal_port_free(int a, int b, cm_seed_req held);
    cm_seed_req burst[$];
    cm_seed_req ok;
    string what = "seed_refusal_wait, port free";
    ok = seeds.request(b);
    refusal_burst(a, held, burst);
    seeds.wait_answer(ok, 200);
    foreach (burst[i]) seeds.wait_answer(burst[i], 200);
    check_status(ok, CM_SEED_OK);
    check_port_rule(ok, burst[0], what);
    judge_burst(burst, held, what);
    $display("%s: OK request of function %0d taken at %0d, its last beat at %0d", what, b,
             ok.accepted, ok.answered);
  endtask

  // A request of the function that stays held until its deadline, on a pool
  // that the stopped sources leave below 16 words
  task automatic hold_one(int a, output cm_seed_req held);
    bit [31:0] level;
    longint arrival;
    held = seeds.request(a);
    wait_taken(held, "seed_refusal_wait");
    repeat (50) @(posedge clk);
    read_register(a, CM_FN_LEVEL, level, arrival);
    check(!held.done && level[CM_LEVEL_W-1:0] < CM_SEED_TAKE_WORDS, $sformatf(
          "seed_refusal_wait: case not reached, held request %s with %0d words in the pool",
          held.done ? "answered" : "open", level[CM_LEVEL_W-1:0]));
  endtask

  task automatic test_seed_refusal_wait();
    cm_seed_req held;
    int a = 5;
    int b = 6;
    int stalls[] = '{0, 1, 3, 6, 10};
    int delays[] = '{0, 1, 2};
    bit [31:0] level = 0;
    longint arrival;
    longint start;
    cm_req r;
    set_sideband(1, CM_NVF, 16'h3C00, 16'h0001, 16'h0001);
    all_sources(100);
    start_env();
    start_seeds();
    seeds.back_to_back = 1;
    apply_reset(20);
    guest[0].reg_write(CM_POOL_CFG + 16'(4 * b), (32'(CM_CAP_MAX) << CM_POOL_CFG_CAP_LO) | 32'd8);
    wait_all_healthy(20000);
    ref_model.seed_health = SEED_HEALTH_UP;

    // POOLS
    // Window reads keep the other function active until its pool holds the
    // words of every OK answer, and go on after the sources stop, so that
    // digests still on their way land there too
    start = vif.cycle;
    while (level[CM_LEVEL_W-1:0] < (REFUSAL_SEEDS + 1) * CM_SEED_TAKE_WORDS &&
           vif.cycle < start + 40000) begin
      guest[b].window_read(2, r);
      repeat (300) @(posedge clk);
      read_register(b, CM_FN_LEVEL, level, arrival);
    end
    check(level[CM_LEVEL_W-1:0] >= (REFUSAL_SEEDS + 1) * CM_SEED_TAKE_WORDS, $sformatf(
          "seed_refusal_wait: function %0d pool at %0d words", b, level[CM_LEVEL_W-1:0]));
    all_sources(0);
    repeat (10) begin
      guest[b].window_read(2, r);
      repeat (300) @(posedge clk);
    end
    repeat (1000) @(posedge clk);
    watch_req_ready = 1;

    // REFUSALS BEHIND SEED_RSP_READY LOW
    hold_one(a, held);
    foreach (stalls[i]) refusal_stalled(a, held, stalls[i]);
    seeds.wait_answer(held, 2200);
    check_status(held, CM_SEED_EMPTY);

    // REFUSALS BEHIND AN OK ANSWER
    hold_one(a, held);
    foreach (delays[i]) refusal_behind_ok(a, b, held, delays[i]);
    repeat (2) refusal_port_free(a, b, held);
    seeds.wait_answer(held, 2200);
    check_status(held, CM_SEED_EMPTY);

    watch_req_ready = 0;
  endtask

  // Requests of one function that overlap around a held request's deadline,
  // with the answer port always ready. The second request is taken two
  // cycles before the first one's EMPTY is offered, so it is refused while
  // that answer leaves, and the third is taken in the cycle after the refusal
  // leaves and is held to its own deadline. Then requests come back to back from a held
  // request's take on.
  task automatic test_seed_overlap();
    cm_seed_req first;
    cm_seed_req second;
    cm_seed_req third;
    cm_seed_req burst[$];
    int f = 5;
    int held = 0;
    longint start;
    set_sideband(1, CM_NVF, 16'h3C00, 16'h0001, 16'h0001);
    all_sources(0);
    noise.source[0].valid_pct = 100;
    start_env();
    start_seeds();
    apply_reset(20);
    wait_source_healthy(0, 12000);

    // No further sample, so the pools stay dry and the source stays healthy
    noise.source[0].valid_pct = 0;
    ref_model.seed_health = SEED_HEALTH_UP;

    first = seeds.request(f);
    while (first.accepted < 0) @(posedge clk);
    do @(negedge clk); while (vif.cycle < first.accepted + CM_SEED_DEADLINE - 1);
    second = seeds.request(f);
    third  = seeds.request(f);
    seeds.wait_answer(first, 2200);
    seeds.wait_answer(second, 100);
    seeds.wait_answer(third, 2200);
    check_status(first, CM_SEED_EMPTY);
    check_status(second, CM_SEED_EMPTY);
    check_status(third, CM_SEED_EMPTY);
    check(second.accepted <= first.answered && second.answered > first.answered, $sformatf(
          "second request taken at %0d and answered at %0d, first answered at %0d",
          second.accepted - first.accepted, second.answered - first.accepted,
          first.answered - first.accepted));
    check(third.accepted == second.answered + 1, $sformatf(
          "third request taken %0d cycles after the second one's answer",
          third.accepted - second.answered));
    check(third.answered - third.accepted >= CM_SEED_DEADLINE, $sformatf(
          "third request answered after %0d cycles, not held", third.answered - third.accepted));
    $display(
        "seed_overlap: first EMPTY after %0d cycles, second taken at %0d and EMPTY after %0d, third taken at %0d and EMPTY after %0d",
        first.answered - first.accepted, second.accepted - first.accepted,
        second.answered - second.accepted, third.accepted - first.accepted,
        third.answered - third.accepted);

    // Back to back from a held request's take on, past its deadline
    first = seeds.request(f);
    while (first.accepted < 0) @(posedge clk);
    start = first.accepted;
    while (vif.cycle < start + 2600) begin
      @(negedge clk);
      if (seeds.pending.size() == 0) burst.push_back(seeds.request(f));
    end
    seeds.wait_answer(first, 2200);
    foreach (burst[i]) seeds.wait_answer(burst[i], 2200);
    check_status(first, CM_SEED_EMPTY);
    foreach (burst[i]) begin
      check_status(burst[i], CM_SEED_EMPTY);
      if (burst[i].answered - burst[i].accepted >= CM_SEED_DEADLINE) held++;
    end
    check(held == 1, $sformatf("%0d of the back-to-back requests held to their deadline", held));
    $display("seed_overlap: %0d requests back to back, %0d held to its deadline", burst.size(),
             held);
    seed_idle(3000);
    quiescent_checks(0, 8);
  endtask
