// RANDOM TEST

bit pause_all;
bit flr_block[NF];
bit sending[NF];
int flr_active;
int gap_max = 40;
int pr_pct = 15;

task automatic random_malformed(int f);
  case ($urandom_range(7))
    0: send_shaped($urandom_range(1) ? 0 : $urandom_range(7, 5), f, 1, 0, 0, 1);
    1: send_shaped(OP_GEN, $urandom_range(63, NF), 1, 0, 0, 1);
    2: send_shaped(OP_RESEED, f, 1, 0, 1, $urandom_range(3, 1));
    3: send_shaped(OP_GEN, f, 2, 0, 0, $urandom_range(4, 2));
    4: send_shaped(OP_GEN, f, $urandom_range(1) ? 0 : $urandom_range(511, 257), 0, 0, 1);
    5: send_shaped(OP_UNINST, f, 1, 0, 1, 4);
    6: send_shaped(OP_INST, f, 1, 0, 1, $urandom_range(7, 5));
    default: dropped_beats();
  endcase
endtask

task automatic random_command(int f);
  int pick = $urandom_range(999);
  bit a = $urandom_range(2) == 0;
  sending[f] = 1;
  if (pick < 70) cmd(OP_INST, f, 1, 0, $urandom_range(1));
  else if (pick < 150) cmd(OP_RESEED, f, 1, 0, a);
  else if (pick < 880) begin
    int n = ($urandom_range(24) == 0) ? $urandom_range(256, 100) : $urandom_range(24, 1);
    cmd(OP_GEN, f, n, $urandom_range(99) < pr_pct, a);
  end else if (pick < 920) cmd(OP_UNINST, f);
  else random_malformed(f);
  sending[f] = 0;
endtask

task automatic random_instance(int f, longint stop);
  while (vif.cycle < stop) begin
    if (pause_all || flr_block[f]) begin
      @(posedge clk);
      continue;
    end
    if (model.unanswered(f) >= 2 || model.has_maybe(f)) begin
      // Now and then a third command while the first surely runs
      if (model.queue[f].size() >= 2 && !model.has_maybe(f) &&
          model.surely_running(model.queue[f][0]) && $urandom_range(1999) == 0)
        random_command(f);
      else @(posedge clk);
      continue;
    end
    random_command(f);
    repeat ($urandom_range(gap_max)) @(posedge clk);
  end
endtask

task automatic random_flrs(longint stop, int gap_min, int gap_max_flr);
  while (vif.cycle < stop) begin
    int f = $urandom_range(NF - 1);
    repeat ($urandom_range(gap_max_flr, gap_min)) @(posedge clk);
    if (pause_all || flr_block[f] || vif.cycle >= stop) continue;
    flr_active++;
    flr_block[f] = 1;
    while (sending[f]) @(posedge clk);
    repeat (EDGE + 4) @(posedge clk);
    flr(f, $urandom_range(40), $urandom_range(3) == 0);
    flr_block[f] = 0;
    flr_active--;
  end
endtask

// Settings and unmapped addresses read back in traffic
task automatic random_registers(longint stop);
  while (vif.cycle < stop) begin
    repeat ($urandom_range(800, 200)) @(posedge clk);
    if (pause_all) continue;
    case ($urandom_range(4))
      0: reg_check(CM_DRBG_R_INTERVAL_LO, "RESEED_INTERVAL_LO");
      1: reg_check(CM_DRBG_R_SEED_TIMEOUT, "SEED_TIMEOUT");
      2: reg_check(CM_DRBG_R_CTRL, "CTRL");
      3: begin
        bit [9:0] a = 10'h200 + 10'(4 * $urandom_range(127));
        reg_write(a, $urandom());
        reg_check(a, "unmapped address");
      end
      default: reg_check(CM_DRBG_R_INTERVAL_HI, "RESEED_INTERVAL_HI");
    endcase
  end
endtask

// Quiet points: everything is checked, and only here do settings change
task automatic random_checkpoints(longint stop, int every);
  longint intervals[$] = '{0, 1, 2, 5, 40, CM_DRBG_INTERVAL_RESET};
  int timeouts[$] = '{0, 150, 400, 900, 2500};
  while (vif.cycle + every < stop) begin
    repeat (every) @(posedge clk);
    pause_all = 1;
    while (flr_active != 0) @(posedge clk);
    for (int f = 0; f < NF; f++) while (sending[f]) @(posedge clk);
    quiescent_checks();
    if ($urandom_range(2) == 0) set_interval(intervals[$urandom_range(intervals.size() - 1)]);
    if ($urandom_range(2) == 0) begin
      int t = timeouts[$urandom_range(timeouts.size() - 1)];
      // A zero timeout fails every seed, so it is kept short
      set_timeout(t);
      if (t == 0) begin
        pause_all = 0;
        repeat (every / 8) @(posedge clk);
        pause_all = 1;
        for (int f = 0; f < NF; f++) while (sending[f]) @(posedge clk);
        while (flr_active != 0) @(posedge clk);
        drain();
        set_timeout(600);
      end
    end
    if ($urandom_range(4) == 0) kat_rerun(1);
    rsp_ready_pct = $urandom_range(100, 40);
    $display("[%0d] checkpoint: interval %0d, timeout %0d, rsp_ready %0d%%", vif.cycle,
             model.interval, model.timeout, rsp_ready_pct);
    pause_all = 0;
  end
endtask

task automatic test_random();
  longint run_cycles = 150000;
  longint stop;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  u_seed.lat_min = 4;
  u_seed.lat_max = $urandom_range(300, 40);
  u_seed.ready_pct = $urandom_range(100, 50);
  u_seed.empty_permille = 15;
  u_seed.unhealthy_permille = 10;
  u_seed.reset_permille = 5;
  u_seed.late_permille = 15;
  u_seed.late_next_permille = 15;
  u_seed.silent_permille = 5;
  rsp_ready_pct = $urandom_range(100, 40);
  cmd_gap_pct = $urandom_range(20);
  gap_max = $urandom_range(60, 5);
  $display("random: seed latency 4 to %0d, seed_req_ready %0d%%, rsp_ready %0d%%, gaps %0d%%",
           u_seed.lat_max, u_seed.ready_pct, rsp_ready_pct, cmd_gap_pct);
  boot();
  set_timeout(600);
  set_interval(5);
  stop = vif.cycle + run_cycles;
  fork
    for (int f = 0; f < NF; f++) begin
      fork
        automatic int g = f;
        random_instance(g, stop);
      join_none
    end
    random_flrs(stop, 300, 3000);
    random_flrs(stop, 1000, 6000);
    random_registers(stop);
    random_checkpoints(stop, 20000);
  join
  wait fork;
  quiescent_checks();
endtask
