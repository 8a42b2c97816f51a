  // PERFORMANCE
  localparam int PERF_WINDOW = 200000;
  localparam real PERF_SHARE_BLOCKS = 1.0 / 0.03;  // smallest share that one block keeps within 3%
  localparam real PERF_SLACK_BLOCKS = 1.0;  // one grant of the read-fed scheduler

  int     reads_kept = CM_HRT_LIMIT_DEF;  // window reads each saturating function keeps outstanding
  bit     reading     [CM_NFUNC];
  bit     loop_done   [CM_NFUNC];
  cm_req  last_window [CM_NFUNC];

  // Four healthy full-rate sources, credits inside the condition of the read bound
  task automatic perf_setup();
    for (int s = 0; s < CM_NSRC; s++) begin
      noise.source[s].valid_pct = 100;
      noise.source[s].one_permille = 500;
      noise.source[s].burst_permille = 0;
      noise.source[s].stuck = -1;
    end
    ctrl.tx_ready_pct = 95;
    ctrl.err_ready_pct = 100;
    ctrl.finite_cpl_credits(32, 256, 4, 40);
    check(ctrl.read_bound_holds(), "performance credits outside the condition of the read bound");
    void'($value$plusargs("READS=%d", reads_kept));
  endtask

  // 16-DW window reads back to back, up to the held-read limit outstanding
  task automatic saturate(int f);
    cm_req r;
    guest[f].max_inflight = reads_kept;
    loop_done[f] = 0;
    while (reading[f]) begin
      guest[f].window_read(CM_RD_MAX_DW, r);
      last_window[f] = r;
    end
    loop_done[f] = 1;
  endtask

  task automatic start_reading(int f);
    reading[f] = 1;
    fork
      automatic int g = f;
      saturate(g);
    join_none
  endtask

  task automatic set_weight(int f, int weight);
    guest[0].reg_write(CM_POOL_CFG + 16'(4 * f),
                       (32'(CM_CAP_DEF) << CM_POOL_CFG_CAP_LO) | 32'(weight));
  endtask

  task automatic read_register(int f, bit [15:0] off, output bit [31:0] value,
                               output longint arrival);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    wait_done(r, 3000);
    value   = r.first_dw;
    arrival = r.arrival;
  endtask

  // Entropy bytes per function in completions whose first beat left in [start, stop)
  function automatic void delivered(longint start, longint stop, output longint bytes[CM_NFUNC]);
    foreach (bytes[f]) bytes[f] = 0;
    foreach (ref_model.window_log[i]) begin
      cm_expect e = ref_model.window_log[i];
      if (e.seen && e.first_cycle >= start && e.first_cycle < stop) bytes[e.req.func] += e.bytes;
    end
  endfunction

  function automatic longint first_data(int f);
    longint first = -1;
    foreach (ref_model.window_log[i]) begin
      cm_expect e = ref_model.window_log[i];
      if (e.seen && e.bytes > 0 && (f < 0 || e.req.func == f) &&
          (first < 0 || e.first_cycle < first))
        first = e.first_cycle;
    end
    return first;
  endfunction

  function automatic longint last_data(int f, longint cutoff);
    longint last = -1;
    foreach (ref_model.window_log[i]) begin
      cm_expect e = ref_model.window_log[i];
      if (e.seen && e.bytes > 0 && e.req.func == f && e.req.arrival <= cutoff &&
          e.first_cycle > last)
        last = e.first_cycle;
    end
    return last;
  endfunction

  task automatic stop_all_reading(int timeout);
    foreach (reading[f]) reading[f] = 0;
    wait_idle(timeout);
  endtask

  // Every function reads from reset, and the bits it receives are counted
  task automatic test_throughput();
    longint window = PERF_WINDOW;
    longint start;
    longint stop;
    longint bytes[CM_NFUNC];
    longint total = 0;
    longint arrival;
    longint digest_cycle;
    longint first;
    bit [31:0] digests;
    bit [31:0] value;
    int dropped = 0;
    int quarantined = 0;
    real bits_per_cycle;
    string line = "";

    void'($value$plusargs("WINDOW=%d", window));
    set_sideband(1, CM_NVF, 16'h3000, 16'h0004, 16'h0001);
    perf_setup();
    start_env();
    apply_reset(20);
    start = vif.cycle - 1;
    stop  = start + window;
    for (int f = 0; f < CM_NFUNC; f++) start_reading(f);

    // Conditioner count at the end of the window, from a spare PF slot
    while (vif.cycle < stop - 40) @(posedge clk);
    guest[0].max_inflight = reads_kept + 1;
    read_register(0, CM_CND_DIGESTS, digests, digest_cycle);
    while (vif.cycle < stop) @(posedge clk);
    stop_all_reading(6000);
    for (int s = 0; s < CM_NSRC; s++) begin
      read_register(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_DROPS, value, arrival);
      dropped += value;
      read_register(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_QUARS, value, arrival);
      quarantined += value;
    end

    delivered(start, stop, bytes);
    foreach (bytes[f]) begin
      total += bytes[f];
      line = {line, $sformatf(" %0d:%0d", f, bytes[f] / CM_BLOCK_BYTES)};
    end
    first = first_data(-1);
    bits_per_cycle = 8.0 * total / window;
    $display("throughput: blocks per function%s", line);
    $display("throughput: %0d bytes in %0d cycles from reset, %0.4f bits per cycle (target 0.95)",
             total, window, bits_per_cycle);
    $display(
        "throughput: first data at cycle %0d after reset, %0d digests taken by cycle %0d, %0d windows logged",
        first - start, digests, digest_cycle - start, noise.windows_logged);
    $display(
        "throughput: %0d windows dropped, %0d quarantined, %0d bytes taken but not delivered by the end",
        dropped, quarantined, 32 * longint'(digests) - total);
    check(bits_per_cycle >= 0.95, $sformatf(
          "throughput %0.4f bits per cycle, below 0.95", bits_per_cycle));
    check(dropped == 0 && quarantined == 0, "healthy full-rate sources lost windows");
  endtask

  // 32 VFs at weights 1 to 8, PF idle, shares measured over the window
  task automatic test_fairness();
    longint window = PERF_WINDOW;
    longint start;
    longint stop;
    longint bytes[CM_NFUNC];
    longint total = 0;
    int weight[CM_NFUNC];
    int weight_sum = 0;
    int asserted = 0;
    int misses = 0;
    real worst = 0.0;
    real worst_blocks = 0.0;
    int worst_vf = 0;

    void'($value$plusargs("WINDOW=%d", window));
    set_sideband(1, CM_NVF, 16'h3100, 16'h0002, 16'h0001);
    perf_setup();
    start_env();
    apply_reset(20);
    start = vif.cycle - 1;
    stop  = start + window;

    for (int f = 1; f <= CM_NVF; f++) begin
      weight[f] = 1 + f % 8;
      weight_sum += weight[f];
      set_weight(f, weight[f]);
    end
    for (int f = 1; f <= CM_NVF; f++) start_reading(f);
    while (vif.cycle < stop) @(posedge clk);
    stop_all_reading(6000);

    delivered(start, stop, bytes);
    for (int f = 1; f <= CM_NVF; f++) total += bytes[f];
    check(bytes[0] == 0, $sformatf("idle PF received %0d bytes", bytes[0]));
    $display("fairness: %0d bytes (%0d blocks) to VFs in %0d cycles, weight sum %0d", total,
             total / CM_BLOCK_BYTES, window, weight_sum);
    $display("fairness:  VF weight  share  delivered  blocks off  error %%");
    for (int f = 1; f <= CM_NVF; f++) begin
      real share = real'(total) * weight[f] / weight_sum / CM_BLOCK_BYTES;
      real got = real'(bytes[f]) / CM_BLOCK_BYTES;
      real error = share > 0 ? 100.0 * (got - share) / share : 0.0;
      real size = error < 0 ? -error : error;
      real off = got - share;
      real off_size = off < 0 ? -off : off;
      bit measured = share >= PERF_SHARE_BLOCKS;
      $display("fairness: %3d %6d %6.1f %10.2f %11.2f %8.2f%s", f, weight[f], share, got, off,
               error, measured ? "  asserted" : "");

      // Every VF, whatever its share, ends within one block
      if (off_size > worst_blocks) begin
        worst_blocks = off_size;
        worst_vf = f;
      end
      check(off_size <= PERF_SLACK_BLOCKS, $sformatf(
            "VF %0d weight %0d: %0.2f blocks against a share of %0.2f, %0.2f blocks off (bound %0.1f)",
            f, weight[f], got, share, off, PERF_SLACK_BLOCKS));
      if (measured) begin
        asserted++;
        if (size > worst) worst = size;
        check(size <= 3.0, $sformatf(
              "VF %0d weight %0d: %0.2f blocks against a share of %0.2f (%0.2f%%)", f, weight[f],
              got, share, error));
      end else if (size > 3.0) begin
        misses++;
        $display(
            "fairness: miss below %0.1f blocks of share: VF %0d weight %0d, %0.2f blocks against %0.2f (%0.2f%%)",
            PERF_SHARE_BLOCKS, f, weight[f], got, share, error);
      end
    end
    $display(
        "fairness: %0d VFs asserted within 3%% (worst %0.2f%%), %0d misses among the VFs with smaller shares",
        asserted, worst, misses);
    $display("fairness: largest deviation %0.2f blocks (VF %0d weight %0d), bound %0.1f block",
             worst_blocks, worst_vf, weight[worst_vf], PERF_SLACK_BLOCKS);
  endtask

  // Several VFs read, then the heaviest stops and its refill share must move
  task automatic test_idle_release();
    int idle_vf = 1;
    int busy_vfs[$] = '{2, 3, 4};
    longint start;
    longint stop_cycle;
    longint last_rise = -1;
    longint served;
    longint refill_seen;
    longint observe = 10000;
    longint settle = 2000;
    longint window_a;
    longint window_b;
    longint earlier[CM_NFUNC];
    longint after[CM_NFUNC];
    longint before_bytes = 0;
    longint after_bytes = 0;
    longint release_cycles;
    bit [31:0] digests_a;
    bit [31:0] digests_b;
    int level = 0;
    int polls = 0;
    real before_rate;
    real after_rate;

    set_sideband(1, CM_NVF, 16'h3200, 16'h0001, 16'h0001);
    perf_setup();
    start_env();
    apply_reset(20);
    start = vif.cycle - 1;
    set_weight(idle_vf, 8);
    foreach (busy_vfs[i]) set_weight(busy_vfs[i], 1);
    start_reading(idle_vf);
    foreach (busy_vfs[i]) start_reading(busy_vfs[i]);

    // Steady state well past startup, then the idle VF stops
    while (vif.cycle < start + 30000) @(posedge clk);
    reading[idle_vf] = 0;
    wait (loop_done[idle_vf]);
    while (last_window[idle_vf].arrival == 0) @(posedge clk);
    stop_cycle = last_window[idle_vf].arrival;
    guest[idle_vf].max_inflight = reads_kept + 1;
    $display("idle_release: VF %0d last window read arrived at cycle %0d after reset", idle_vf,
             stop_cycle - start);

    // Level polls of the idle VF, and the digest count around the settled part
    fork
      while (vif.cycle < stop_cycle + observe) begin
        cm_req r;
        guest[idle_vf].reg_read(CM_FN_LEVEL, 1, r);
        wait_done(r, 3000);
        polls++;
        if (r.first_dw[CM_LEVEL_W-1:0] > level) last_rise = vif.cycle;
        level = r.first_dw[CM_LEVEL_W-1:0];
        repeat (32) @(posedge clk);
      end
      begin
        while (vif.cycle < stop_cycle + settle) @(posedge clk);
        read_register(0, CM_CND_DIGESTS, digests_a, window_a);
        while (vif.cycle < stop_cycle + observe) @(posedge clk);
        read_register(0, CM_CND_DIGESTS, digests_b, window_b);
      end
    join
    stop_all_reading(6000);

    // Release is the later of the last level rise and the last held read served with data
    served = last_data(idle_vf, stop_cycle);
    refill_seen = last_rise > served ? last_rise : served;
    release_cycles = refill_seen - stop_cycle;
    delivered(stop_cycle - 8000, stop_cycle, earlier);
    delivered(window_a, window_b, after);
    foreach (busy_vfs[i]) begin
      before_bytes += earlier[busy_vfs[i]];
      after_bytes  += after[busy_vfs[i]];
    end
    before_rate = 8.0 * before_bytes / 8000;
    after_rate  = 8.0 * after_bytes / (window_b - window_a);
    $display(
        "idle_release: last refill seen %0d cycles after the last read (last level rise %0d, last data %0d, %0d polls, level %0d)",
        release_cycles, last_rise < 0 ? -1 : last_rise - stop_cycle,
        served < 0 ? -1 : served - stop_cycle, polls, level);
    $display(
        "idle_release: other VFs %0.3f bits per cycle before, %0.3f from %0d cycles after (%0d of %0d digest bytes)",
        before_rate, after_rate, settle, after_bytes, 32 * (digests_b - digests_a));
    check(release_cycles <= 2000, $sformatf(
          "VF %0d still refilled %0d cycles after its last read", idle_vf, release_cycles));
    check(after_rate > before_rate, "other VFs did not gain the idle VF's share");
    check(after_bytes + 32 * busy_vfs.size() >= 32 * longint'(digests_b - digests_a), $sformatf(
          "other VFs received %0d bytes of %0d digested after the release", after_bytes,
          32 * (digests_b - digests_a)));
  endtask
