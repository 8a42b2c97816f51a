// ENGINE TRAFFIC
localparam int RETRY_BOUND = 64;  // cycles for a seed the pool already holds

int inst_tries[CM_NFUNC];

// Instantiates until the model holds the instance ready
task automatic engine_instantiate(int f, longint stop);
  while (u_engine.model.state[f] != CM_DRBG_IS_READY && vif.cycle < stop) begin
    u_engine.cmd(CM_DRBG_OP_INST, f, 1, 0, $urandom_range(1));
    inst_tries[f]++;
    u_engine.settle(f, 20000);
  end
endtask

task automatic engine_loop(int f, longint stop, int pr_pct, int max_count, int max_gap);
  engine_instantiate(f, stop);
  while (vif.cycle < stop) begin
    u_engine.cmd(CM_DRBG_OP_GEN, f, $urandom_range(max_count, 1), $urandom_range(99) < pr_pct,
                 $urandom_range(3) == 0);
    u_engine.settle(f, 20000);
    repeat ($urandom_range(max_gap)) @(posedge clk);
  end
endtask

task automatic start_engines(longint stop, int pr_pct, int max_count, int max_gap);
  for (int f = 0; f < CM_NFUNC; f++) begin
    fork
      automatic int g = f;
      engine_loop(g, stop, pr_pct, max_count, max_gap);
    join_none
  end
endtask

// EP TRAFFIC
task automatic read_loop(int f, int max_len, int max_gap);
  cm_req r;
  while (traffic_on) begin
    guest[f].window_read($urandom_range(max_len, 2), r);
    repeat ($urandom_range(max_gap)) @(posedge clk);
  end
endtask

task automatic stop_traffic_at(longint stop);
  while (vif.cycle < stop) @(posedge clk);
  traffic_on = 0;
  foreach (reading[f]) reading[f] = 0;
endtask

// Four healthy full-rate sources and completion credits inside the condition
// of the read bound, as the EP bench measures throughput
task automatic full_rate_setup();
  for (int s = 0; s < CM_NSRC; s++) begin
    noise.source[s].valid_pct = 100;
    noise.source[s].one_permille = 500;
    noise.source[s].burst_permille = 0;
    noise.source[s].stuck = -1;
  end
  ctrl.tx_ready_pct = 95;
  ctrl.err_ready_pct = 100;
  ctrl.finite_cpl_credits(32, 256, 4, 40);
  check(ctrl.read_bound_holds(), "credits outside the condition of the read bound");
endtask

task automatic wait_pool(int f, int words, int timeout);
  bit [31:0] value = 0;
  longint start = vif.cycle;
  while (value[CM_LEVEL_W-1:0] < words && vif.cycle < start + timeout) begin
    read_reg(f, CM_FN_LEVEL, value);
    if (value[CM_LEVEL_W-1:0] < words) repeat (200) @(posedge clk);
  end
  check(value[CM_LEVEL_W-1:0] >= words, $sformatf(
        "function %0d pool at %0d words after %0d cycles", f, value[CM_LEVEL_W-1:0], timeout));
endtask

function automatic cm_seed_req last_seed(int f);
  for (int i = seeds.answered.size() - 1; i >= 0; i--)
    if (seeds.answered[i].func == f) return seeds.answered[i];
  return null;
endfunction

// END OF TEST
task automatic finish_integ();
  u_engine.drain(30000);
  seeds.final_checks();
  seeds.summary();
  test_errors += seeds.errors;
  test_errors += u_engine.close();
  finish_test();
endtask

// SEED_OWNER
// Reads and rings at mixed weights on every function while every engine
// instance generates, with prediction resistance now and then
task automatic test_seed_owner();
  longint run_cycles = 150000;
  longint stop;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  full_rate_setup();
  boot(16'h0800);
  u_engine.wait_ready(4000);
  wait_healthy(4'hF, 20000);
  for (int f = 1; f <= CM_NVF; f++) set_weight(f, 1 + f % 8);

  // Two rings of the smallest size with rare doorbells, so that rings and
  // reads leave part of the entropy rate for seeds
  for (int f = 3; f <= CM_NVF; f += 16) begin
    ring[f].gap_min = 20000;
    ring[f].gap_max = 30000;
    ring[f].setup(CM_RING_K_MIN, 0);
    ring[f].enable();
  end

  stop = vif.cycle + run_cycles;
  traffic_on = 1;
  fork
    begin
      for (int f = 0; f < CM_NFUNC; f++) begin
        fork
          automatic int g = f;
          if (g % 16 == 3) ring[g].run(stop);
          else read_loop(g, 4, 16000);
        join_none
      end
      start_engines(stop, 5, 8, 3000);
      stop_traffic_at(stop);
      wait fork;
    end
  join

  for (int f = 0; f < CM_NFUNC; f++) begin
    check(u_engine.model.state[f] == CM_DRBG_IS_READY, $sformatf(
          "instance %0d not instantiated after %0d tries", f, inst_tries[f]));
    check(u_engine.seeds_ok[f] > 0, $sformatf("no seed delivered to instance %0d", f));
  end
  $display("seed_owner: %0d seed requests, %0d OK, %0d EMPTY, %0d UNHEALTHY, %0d RESET",
           seeds.requests, seeds.status_count[CM_SEED_OK], seeds.status_count[CM_SEED_EMPTY],
           seeds.status_count[CM_SEED_UNHEALTHY], seeds.status_count[CM_SEED_RESET]);
  quiesce(20000);
  for (int f = 3; f <= CM_NVF; f += 16) ring_counters(f);
endtask

// LOW_WEIGHT
// A weight-1 VF whose only user is its engine instance, next to 31 VFs that
// saturate with reads
task automatic test_low_weight();
  int f = 5;
  int tries = 0;
  bit refused = 0;
  longint latency = -1;
  cm_seed_req r;
  boot(16'h0900);
  u_engine.wait_ready(4000);
  set_weight(f, 1);
  for (int g = 1; g <= CM_NVF; g++) if (g != f) set_weight(g, 4);
  wait_healthy(4'hF, 20000);
  ref_model.seed_health = SEED_HEALTH_UP;
  for (int g = 1; g <= CM_NVF; g++) if (g != f) start_reading(g);
  repeat (3000) @(posedge clk);

  while (!refused && tries < 8 && u_engine.model.state[f] != CM_DRBG_IS_READY) begin
    u_engine.cmd(CM_DRBG_OP_INST, f, 1, 0, 0);
    tries++;
    u_engine.settle(f, 20000);
    refused = u_engine.last_status[f] == CM_DRBG_ST_NO_ENTROPY;
  end
  check(refused, $sformatf("instantiate of instance %0d never got NO_ENTROPY in %0d tries", f,
                           tries));

  // The pool fills with the share that the seed-wanted flag keeps coming
  wait_pool(f, CM_SEED_TAKE_WORDS, 200000);
  u_engine.cmd(CM_DRBG_OP_INST, f, 1, 0, 0);
  tries++;
  u_engine.settle(f, 20000);
  r = last_seed(f);
  if (r != null) latency = r.answered - r.accepted;
  check(u_engine.last_status[f] == CM_DRBG_ST_OK && r != null && r.status == CM_SEED_OK, $sformatf(
        "retry of instance %0d: response %0d, seed answer %0d", f, u_engine.last_status[f],
        r == null ? -1 : r.status));
  check(latency >= 0 && latency <= RETRY_BOUND, $sformatf(
        "retry seed answered %0d cycles after its request", latency));
  $display("low_weight: %0d instantiates, retry seed answered %0d cycles after its request", tries,
           latency);
  for (int k = 0; k < 4; k++) begin
    u_engine.cmd(CM_DRBG_OP_GEN, f, 4, 0, 0);
    u_engine.settle(f, 20000);
  end
  quiesce(20000);
endtask

// RING_CAP2
// A ring VF at cap 2 whose engine instance reseeds between ring entries
task automatic test_ring_cap2();
  int f = 5;
  longint run_cycles = 60000;
  longint slice = 10000;
  longint stop;
  int reseeds = 0;
  int failed = 0;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  boot(16'h0a00);
  u_engine.wait_ready(4000);
  set_weight(f, CM_WEIGHT_DEF, CM_CAP_MIN);
  wait_healthy(4'hF, 20000);
  ref_model.seed_health = SEED_HEALTH_UP;
  ring[f].setup(8, 0);
  ring[f].enable();
  engine_instantiate(f, vif.cycle + 40000);

  stop = vif.cycle + run_cycles;
  traffic_on = 1;
  fork
    ring[f].run(stop);
    for (int g = 1; g <= 4; g++) begin
      fork
        automatic int h = g;
        read_loop(h, 4, 4000);
      join_none
    end
    stop_traffic_at(stop);
    while (vif.cycle < stop) begin
      u_engine.cmd(CM_DRBG_OP_RESEED, f, 1, 0, $urandom_range(1));
      u_engine.settle(f, 20000);
      reseeds++;
      if (u_engine.last_status[f] != CM_DRBG_ST_OK) failed++;
      u_engine.cmd(CM_DRBG_OP_GEN, f, 2, 0, 0);
      u_engine.settle(f, 20000);
      repeat ($urandom_range(3000, 1000)) @(posedge clk);
    end
    begin
      longint entries = host.ring[f].entries;
      int seeded = u_engine.seeds_ok[f];
      for (int k = 0; vif.cycle + slice <= stop; k++) begin
        repeat (slice) @(posedge clk);
        $display("ring_cap2: slice %0d, %0d ring entries, %0d seeds", k,
                 host.ring[f].entries - entries, u_engine.seeds_ok[f] - seeded);
        check(host.ring[f].entries > entries, $sformatf("ring of VF %0d stalled in slice %0d", f, k));
        check(u_engine.seeds_ok[f] > seeded, $sformatf("seeds of VF %0d stalled in slice %0d", f, k));
        entries = host.ring[f].entries;
        seeded  = u_engine.seeds_ok[f];
      end
    end
  join
  // A reseed may end NO_ENTROPY when the function's share does not fill its
  // pool before the seed deadline, as the specification allows. What the cap
  // of 2 blocks must not do is stop either stream, which the slices check.
  check(failed < reseeds, $sformatf("all %0d reseeds of instance %0d failed", reseeds, f));
  $display("ring_cap2: %0d ring entries and %0d seeds over %0d cycles, %0d reseeds failed",
           host.ring[f].entries, u_engine.seeds_ok[f], run_cycles, failed);
  quiesce(20000);
  ring_counters(f);
endtask

// THROUGHPUT
// Every engine instance is instantiated first, because held reads of a
// function go ahead of its seeds. Then every function reads while every
// instance generates at the default reseed interval, and seed words count as
// output.
task automatic test_throughput();
  longint window = 200000;
  longint start;
  longint stop;
  longint window_bytes = 0;
  longint seed_bytes = 0;
  int seeds_in = 0;
  real bits_per_cycle;
  void'($value$plusargs("WINDOW=%d", window));
  set_sideband(1, CM_NVF, 16'h0b00, 16'h0001, 16'h0001);
  full_rate_setup();
  start_env();
  apply_reset(20);
  u_engine.wait_ready(4000);
  wait_healthy(4'hF, 20000);
  fork
    begin
      for (int f = 0; f < CM_NFUNC; f++) begin
        fork
          automatic int g = f;
          engine_instantiate(g, vif.cycle + 100000);
        join_none
      end
      wait fork;
    end
  join
  for (int f = 0; f < CM_NFUNC; f++)
    check(u_engine.model.state[f] == CM_DRBG_IS_READY, $sformatf(
          "instance %0d not instantiated after %0d tries", f, inst_tries[f]));

  start = vif.cycle;
  stop  = start + window;
  for (int f = 0; f < CM_NFUNC; f++) start_reading(f);
  start_engines(stop, 0, 16, 100);
  while (vif.cycle < stop) @(posedge clk);
  foreach (reading[f]) reading[f] = 0;
  for (int f = 0; f < CM_NFUNC; f++) u_engine.settle(f, 20000);
  wait_idle(6000);

  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen && e.first_cycle >= start && e.first_cycle < stop) window_bytes += e.bytes;
  end
  foreach (seeds.answered[i]) begin
    cm_seed_req r = seeds.answered[i];
    if (r.status == CM_SEED_OK && r.answered >= start && r.answered < stop) begin
      seeds_in++;
      seed_bytes += 4 * r.words.size();
    end
  end
  bits_per_cycle = 8.0 * (window_bytes + seed_bytes) / window;
  $display(
      "throughput: %0d window bytes and %0d seeds (%0d bytes) in %0d cycles, %0.4f bits per cycle (target 0.95)",
      window_bytes, seeds_in, seed_bytes, window, bits_per_cycle);
  check(bits_per_cycle >= 0.95, $sformatf("throughput %0.4f bits per cycle, below 0.95",
                                          bits_per_cycle));
  quiesce(20000);
endtask
