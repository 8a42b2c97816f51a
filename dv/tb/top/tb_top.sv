module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  cm_ref_model   ref_model;
  cm_ctrl_model  ctrl;
  cm_noise_model noise;
  cm_guest       guest       [CM_NFUNC];
  cm_seed_agent  seeds;
  bit            seeds_on;
  string         test_name;
  longint        max_cycles;
  int            test_errors;
  bit            traffic_on;

  // WATCHDOG
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    wait (vif.cycle >= max_cycles);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
  end

  function automatic void check(bit ok, string message);
    if (ok) return;
    test_errors++;
    $error("[%0d] %s", vif.cycle, message);
  endfunction

  // SETUP
  `include "sideband.svh"

  task automatic start_env();
    ctrl.silent_sources = noise.silent_mask();
    ctrl.drive_reset_values();
    fork
      ctrl.rx_loop();
      ctrl.rx_watch();
      ctrl.tx_loop();
      ctrl.credit_loop();
      ctrl.err_loop();
      noise.run();
    join_none
  endtask

  task automatic apply_reset(int cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_done(cm_req r, int timeout);
    longint start = vif.cycle;
    while (!r.done && vif.cycle < start + timeout) @(posedge clk);
    check(r.done, $sformatf("no completion within %0d cycles for %s", timeout, r.describe()));
  endtask

  task automatic wait_idle(int timeout);
    longint start = vif.cycle;
    ctrl.tx_ready_pct  = 100;
    ctrl.err_ready_pct = 100;
    while (!ctrl.idle() && vif.cycle < start + timeout) @(posedge clk);
    check(ctrl.idle(), $sformatf("traffic still in flight after a %0d-cycle drain", timeout));
    repeat (200) @(posedge clk);
  endtask

  function automatic bit [31:0] pool_cfg_value();
    bit [31:0] value = $urandom();
    if ($urandom_range(3) == 0) value[3:0] = 0;
    if ($urandom_range(3) == 0) value[14:8] = $urandom_range(127, 65);
    return value;
  endfunction

  // Counters must match what the controller saw once nothing is in flight
  task automatic quiescent_checks(int first, int last);
    cm_req r;
    wait_idle(6000);
    ref_model.quiescent = 1;
    for (int f = first; f <= last; f++) begin
      guest[f].reg_read(CM_FN_WORDS, 2, r);
      guest[f].reg_read(CM_FN_READS, 2, r);
      guest[f].reg_read(CM_FN_HELD, 1, r);
      if (seeds_on) guest[f].reg_read(CM_FN_SEEDS, 1, r);
    end
    guest[0].reg_read(CM_HRT_BUSY, 2, r);
    guest[0].reg_read(CM_GLB_ERR_SENT, 2, r);
    wait_idle(4000);
    ref_model.quiescent = 0;
  endtask

  task automatic wait_source_healthy(int source, int timeout);
    cm_req r;
    longint start = vif.cycle;
    bit healthy = 0;
    while (!healthy && vif.cycle < start + timeout) begin
      guest[0].reg_read(CM_SRC_STATE, 1, r);
      wait_done(r, 2000);
      healthy = r.first_dw[2*source+:2] == CM_SRC_HEALTHY;
      repeat (100) @(posedge clk);
    end
    check(healthy, $sformatf("source %0d not healthy after %0d cycles", source, timeout));
    $display("source %0d healthy at cycle %0d", source, vif.cycle);
  endtask

  // Held reads of one function until the controller has seen enough entropy bytes
  task automatic read_loop(int f, int bytes_wanted, int min_len, int max_len);
    cm_req r;
    while (traffic_on && ctrl.window_bytes < bytes_wanted) begin
      guest[f].window_read($urandom_range(max_len, min_len), r);
      repeat ($urandom_range(20)) @(posedge clk);
    end
  endtask

  bit [15:0] global_regs[] = '{
      CM_GLB_ID,
      CM_GLB_VF,
      CM_SRC_CTRL,
      CM_SRC_STATE,
      CM_CND_CTRL,
      CM_CND_STATUS,
      CM_POOL_ZERO,
      CM_POOL_DED
  };

  // Random mix of one function's traffic
  task automatic random_loop(int f, longint stop_cycle);
    cm_req r;
    while (vif.cycle < stop_cycle) begin
      int pick = $urandom_range(99);
      if (pick < 60) guest[f].window_read($urandom_range(16, 1), r);
      else if (pick < 72) begin
        bit [15:0] off = 4 * $urandom_range(7);
        if (f == 0 && $urandom_range(2) == 0)
          off = global_regs[$urandom_range($size(global_regs)-1)];
        guest[f].reg_read(off, (off <= CM_FN_BUSY && $urandom_range(1)) ? 2 : 1, r);
      end else if (pick < 84) begin
        if (f == 0) begin
          int target = $urandom_range(CM_NVF);
          bit [15:0] base = $urandom_range(1) ? CM_POOL_CFG : CM_HRT_CFG;
          bit [15:0] off = base + 16'(4 * target);
          int len = (target == CM_NVF) ? 1 : $urandom_range(2, 1);
          if ($urandom_range(1))
            guest[f].reg_write(off, pool_cfg_value(), $urandom_range(15, 1), len, pool_cfg_value(),
                               $urandom_range(15, 1));
          guest[f].reg_read(off, len, r);
        end else begin
          guest[f].reg_write(CM_FN_ID, $urandom());
          guest[f].reg_read(CM_FN_ID, 2, r);
        end
      end else if (pick < 92) guest[f].bad_request(bad_row_e'($urandom_range(BAD_ROWS - 1)));
      repeat ($urandom_range(60)) @(posedge clk);
    end
  endtask

  task automatic every_bad_row(int f);
    for (int row = 0; row < BAD_ROWS; row++) guest[f].bad_request(bad_row_e'(row));
  endtask

  // TESTS
  task automatic test_first_proof();
    cm_req r;
    int blocks = 20;
    void'($value$plusargs("BLOCKS=%d", blocks));
    set_sideband(1, 1, 16'h0300, 16'h0008, 16'h0002);
    for (int s = 1; s < CM_NSRC; s++) noise.source[s].valid_pct = 0;
    ctrl.tx_ready_pct = 85;
    ctrl.finite_cpl_credits(8, 32, ctrl.return_min, 60);
    start_env();
    apply_reset(20);

    // Identity and startup
    guest[0].reg_read(CM_GLB_ID, 1, r);
    guest[1].reg_read(CM_FN_ID, 1, r);
    guest[0].reg_read(CM_FN_ID, 2, r);
    wait_source_healthy(0, 12000);
    guest[0].reg_read(CM_CND_STATUS, 1, r);
    wait_done(r, 2000);
    check(r.first_dw[CM_CND_ST_KAT_PASS] && !r.first_dw[CM_CND_ST_KAT_FAIL], $sformatf(
          "known-answer test not passed, CND_STATUS %h", r.first_dw));
    guest[1].reg_read(CM_FN_HEALTH, 1, r);
    wait_done(r, 2000);
    check(r.first_dw == 32'h1, $sformatf("FN_HEALTH %h with only source 0 running", r.first_dw));
    guest[1].bad_request(BAD_NO_FUNCTION, 2);

    // Held reads from the PF and VF 1
    guest[0].max_inflight = 2;
    guest[1].max_inflight = 2;
    traffic_on = 1;
    fork
      read_loop(0, 32 * blocks, 2, 16);
      read_loop(1, 32 * blocks, 2, 16);
    join
    quiescent_checks(0, 1);
    check(ctrl.window_bytes >= 32 * blocks, "too few entropy bytes");
  endtask

  // Starved credits break the condition of the read bound on purpose for the
  // first half of the run, and the bound's checker excuses the reads that
  // meet them. A grant of 16 header and 64 data credits, with returns within
  // 64 cycles, then restores the condition for the second half.
  task automatic test_random_all(bit starved = 0);
    longint run_cycles = 40000;
    bit [15:0] pf = $urandom();
    void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
    set_sideband(1, CM_NVF, pf, $urandom_range(255, 1), $urandom_range(8, 1));
    for (int s = 0; s < CM_NSRC; s++) begin
      noise.source[s].valid_pct = $urandom_range(100, 60);
      noise.source[s].one_permille = $urandom_range(600, 400);
      noise.source[s].burst_permille = 1;
    end
    ctrl.tx_ready_pct = $urandom_range(95, 50);
    ctrl.err_ready_pct = $urandom_range(90, 20);
    ctrl.rx_gap_pct = $urandom_range(30);
    if (starved) begin
      ctrl.finite_cpl_credits(3, 12, 4, 118);
    end else ctrl.random_credits();
    $display(
        "random_all: PF RID %h, first VF offset %0d, stride %0d, tx_ready %0d%%, err_ready %0d%%",
        pf, vif.first_vf_offset, vif.vf_stride, ctrl.tx_ready_pct, ctrl.err_ready_pct);
    $display("random_all: %s", ctrl.credit_text());
    for (int f = 0; f < CM_NFUNC; f++) guest[f].random_be = 1;
    start_env();
    apply_reset(20);

    // The requester ID table may take 40 cycles to build
    repeat (40) @(posedge clk);
    every_bad_row(0);
    every_bad_row(CM_NVF);
    if (starved) begin
      fork
        begin
          repeat (run_cycles / 2) @(posedge clk);
          ctrl.grant(CRED_CPLH, 16);
          ctrl.grant(CRED_CPLD, 64);
          ctrl.return_max = ctrl.bound_return;
          $display("credit_starved: 16 CplH and 64 CplD credits granted at cycle %0d", vif.cycle);
        end
      join_none
    end
    fork
      begin
        longint stop_cycle = vif.cycle + run_cycles;
        for (int f = 0; f < CM_NFUNC; f++) begin
          fork
            automatic int g = f;
            random_loop(g, stop_cycle);
          join_none
        end
        wait fork;
      end
    join
    quiescent_checks(0, CM_NVF);
  endtask

  task automatic test_reset_mid_traffic();
    cm_req r;
    cm_req after[$];
    longint release_cycle;
    set_sideband(1, CM_NVF, 16'h1000, 16'h0011, 16'h0003);
    ctrl.tx_ready_pct = 80;
    ctrl.np_allowance_pct = 100;
    ctrl.credit_inf[CRED_CPLH] = 0;
    ctrl.credit_init[CRED_CPLH] = 8;
    start_env();
    apply_reset(20);

    // Settings that reset must undo
    guest[0].reg_write(CM_POOL_CFG + 4, 32'h0A03);
    guest[0].reg_write(CM_HRT_CFG + 4, 32'h4);
    wait_source_healthy(0, 12000);

    traffic_on = 1;
    fork
      begin
        for (int f = 0; f < 4; f++) begin
          fork
            automatic int g = f;
            read_loop(g, 1 << 30, 2, 16);
          join_none
        end
        wait fork;
      end
    join_none
    while (ctrl.window_bytes < 4 * 32) @(posedge clk);
    repeat ($urandom_range(300)) @(posedge clk);
    while (ctrl.outstanding.size() == 0) @(posedge clk);
    $display("reset asserted at cycle %0d with %0d reads outstanding", vif.cycle,
             ctrl.outstanding.size());
    traffic_on = 0;
    vif.rst_n <= 1'b0;
    repeat (20) @(posedge clk);

    // Presented during reset and held, so they are there in the first cycle after it
    ctrl.drive_in_reset = 1;
    r = guest[0].make(REQ_MWR, CM_POOL_CFG + 8, 1, "first write after reset");
    r.data[0] = 32'h0305;
    guest[0].send_now(r);
    after.push_back(guest[0].make(REQ_MRD, CM_POOL_CFG + 8, 2, "read after reset"));
    after.push_back(guest[0].make(REQ_MRD, CM_POOL_CFG + 4, 1, "read after reset"));
    after.push_back(guest[0].make(REQ_MRD, CM_HRT_CFG + 4, 1, "read after reset"));
    after.push_back(guest[1].make(REQ_MRD, CM_FN_ID, 1, "read after reset"));
    after.push_back(guest[CM_NVF].make(REQ_MRD, CM_FN_ID, 1, "read after reset"));
    guest[0].send_now(after[0]);
    guest[0].send_now(after[1]);
    guest[0].send_now(after[2]);
    guest[1].send_now(after[3]);
    guest[CM_NVF].send_now(after[4]);
    repeat (2) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);
    release_cycle = vif.cycle;
    check(vif.rx_valid, "no access presented in the first cycle after reset");
    foreach (after[i]) wait_done(after[i], 3000);
    ctrl.drive_in_reset = 0;
    $display("first access after reset accepted %0d cycles after release, reads done by %0d",
             r.arrival - release_cycle, vif.cycle - release_cycle);

    traffic_on = 1;
    fork
      begin
        int bytes_before = ctrl.window_bytes;
        for (int f = 0; f < 4; f++) begin
          fork
            automatic int g = f;
            read_loop(g, bytes_before + 4 * 32, 2, 16);
          join_none
        end
        wait fork;
      end
    join
    quiescent_checks(0, 3);
  endtask

  task automatic test_read_bound();
    cm_req held[$];
    cm_req extra;
    longint first_arrival;
    set_sideband(1, CM_NVF, 16'h2000, 16'h0010, 16'h0001);
    noise.source[0].stuck = 0;
    noise.source[1].stuck = 1;
    noise.source[2].valid_pct = 0;
    noise.source[3].valid_pct = 0;
    ref_model.pools_empty = 1;
    ctrl.tx_ready_pct = 85;
    ctrl.finite_cpl_credits(8, 32, 10, 60);
    start_env();
    apply_reset(20);
    repeat (400) @(posedge clk);

    for (int f = 1; f <= 16; f++) begin
      for (int k = 0; k < 2; k++) begin
        cm_req r;
        guest[f].max_inflight = 2;
        guest[f].window_read(16, r);
        held.push_back(r);
      end
    end
    while (ctrl.np_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    first_arrival = held[0].arrival;
    guest[17].window_read(8, extra);
    wait_done(extra, 3000);
    foreach (held[i]) wait_done(held[i], 3000);
    if (extra.arrival < first_arrival + CM_HRT_DEADLINE)
      check(extra.header_dw[CM_EH_BUSY], "read beyond 32 held entries not busy");
    foreach (held[i])
      check(held[i].header_dw[CM_EH_EXPIRED] && held[i].header_dw[7:0] == 0, $sformatf(
            "held read %0d: header %h, expected empty and expired", i, held[i].header_dw));
    $display("read_bound: 32 held reads arrived over %0d cycles", held[31].arrival - first_arrival);
    quiescent_checks(1, 17);
  endtask

  // Register reads and bad requests that keep completions queued
  task automatic completion_load(int f);
    cm_req r;
    while (traffic_on) begin
      int pick = $urandom_range(9);
      if (pick < 6) guest[f].reg_read(4 * $urandom_range(7), $urandom_range(2, 1), r);
      else if (pick < 8) guest[f].bad_request(BAD_UNMAPPED);
      else guest[f].bad_request($urandom_range(1) ? BAD_ACCESS_RULE : BAD_POISONED);
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  // 32 held reads expire together at the edge of the credit condition, with
  // TX stalls around their deadlines when asked for
  task automatic test_read_bound_edge(bit stalls = 0);
    cm_req held[$];
    cm_req extra;
    longint first_arrival;
    set_sideband(1, CM_NVF, 16'h2400, 16'h0020, 16'h0002);
    noise.source[0].stuck = 0;
    noise.source[1].stuck = 1;
    noise.source[2].valid_pct = 0;
    noise.source[3].valid_pct = 0;
    ref_model.pools_empty = 1;
    ctrl.tx_ready_pct = $urandom_range(90, 60);
    if (stalls) ctrl.tx_ready_pct = 100;
    ctrl.finite_cpl_credits(ctrl.bound_cplh, ctrl.bound_cpld, ctrl.bound_return, ctrl.bound_return);
    $display("read_bound_edge: tx_ready %0d%%, %s", ctrl.tx_ready_pct, ctrl.credit_text());
    start_env();
    apply_reset(20);
    repeat (400) @(posedge clk);

    // Held reads first, so that they arrive within a few cycles of each other
    for (int f = 1; f <= 16; f++) begin
      for (int k = 0; k < 2; k++) begin
        cm_req r;
        guest[f].max_inflight = 2;
        guest[f].window_read(16, r);
        held.push_back(r);
      end
    end
    while (ctrl.np_queue.size() > 0) @(posedge clk);
    first_arrival = held[0].arrival;
    guest[17].window_read(16, extra);

    // A long stall over the first deadlines, then short ones while the
    // expired completions drain
    if (stalls) begin
      ctrl.stall_tx(first_arrival + CM_HRT_DEADLINE - 40, 300);
      for (int k = 0; k < 24; k++) begin
        ctrl.stall_tx(first_arrival + CM_HRT_DEADLINE + 300 + 37 * k, $urandom_range(30, 5));
      end
    end

    // Load from every other function until the held reads are done
    traffic_on = 1;
    for (int f = 0; f < CM_NFUNC; f++) begin
      if (f >= 1 && f <= 17) continue;
      fork
        automatic int g = f;
        completion_load(g);
      join_none
    end
    foreach (held[i]) wait_done(held[i], 4000);
    repeat (200) @(posedge clk);
    traffic_on = 0;

    foreach (held[i])
      check(held[i].header_dw[CM_EH_EXPIRED] && held[i].header_dw[7:0] == 0, $sformatf(
            "held read %0d: header %h, expected empty and expired", i, held[i].header_dw));
    check(extra.header_dw[CM_EH_BUSY], $sformatf(
          "read beyond 32 held entries: header %h, expected busy", extra.header_dw));
    $display(
        "read_bound_edge: 32 held reads arrived over %0d cycles, %0d register and bad completions",
        held[31].arrival - first_arrival, ctrl.cpls_checked - ctrl.window_cpls);
    $display("read_bound_edge: longest wait %0d cycles with tx_ready high (bound %0d), %0d stalls",
             ctrl.window_wait_max, ctrl.latency_bound, ctrl.stall_start.size());
    quiescent_checks(0, CM_NVF);
  endtask

  // Window reads of one function, up to its in-flight limit, until the stop cycle
  task automatic hold_reads(int f, longint stop_cycle, int min_len, int max_len);
    cm_req r;
    while (vif.cycle < stop_cycle) begin
      guest[f].window_read($urandom_range(max_len, min_len), r);
      repeat ($urandom_range(8)) @(posedge clk);
    end
  endtask

  task automatic hold_reads_all(int first, int last, longint stop_cycle);
    fork
      begin
        for (int f = first; f <= last; f++) begin
          fork
            automatic int g = f;
            hold_reads(g, stop_cycle, 2, 16);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // Every function keeps four window reads in flight while TX stops for
  // 1,000 cycles in every 3,000, with completion credits at the bound's
  // condition
  task automatic test_read_bound_stall();
    longint start;
    longint run_cycles = 15000;
    void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
    set_sideband(1, CM_NVF, 16'h2800, 16'h0010, 16'h0001);
    ctrl.finite_cpl_credits(ctrl.bound_cplh, ctrl.bound_cpld, 10, 60);
    start_env();
    apply_reset(20);
    repeat (40) @(posedge clk);

    start = vif.cycle;
    for (longint s = start + 500; s < start + run_cycles; s += 3000) ctrl.stall_tx(s, 1000);
    for (int f = 0; f < CM_NFUNC; f++) guest[f].max_inflight = 4;
    hold_reads_all(0, CM_NVF, start + run_cycles);
    $display("read_bound_stall: %0d stalls of 1,000 cycles, %0d window completions, %0d expired",
             ctrl.stall_start.size(), ctrl.window_cpls, ctrl.expired_seen);
    check(ctrl.expired_seen > 0, "no read waited to its deadline");
    quiescent_checks(0, CM_NVF);
  endtask

  // Half the functions keep four window reads each in flight on one completion
  // header credit and four data credits, each back within 60 cycles
  task automatic test_read_bound_cred1();
    longint run_cycles = 12000;
    void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
    set_sideband(1, CM_NVF, 16'h2C00, 16'h0010, 16'h0001);
    ctrl.finite_cpl_credits(1, 4, 4, 60);
    $display("read_bound_cred1: %s", ctrl.credit_text());
    start_env();
    apply_reset(20);
    repeat (40) @(posedge clk);

    for (int f = 0; f <= 16; f++) guest[f].max_inflight = 4;
    hold_reads_all(0, 16, vif.cycle + run_cycles);
    $display("read_bound_cred1: %0d window completions, %0d busy, %0d expired", ctrl.window_cpls,
             ctrl.busy_seen, ctrl.expired_seen);
    quiescent_checks(0, 16);
  endtask

  `include "perf_tests.svh"
  `include "seed_tests.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    vif.flr_req = '0;
    vif.bus_master_en = '1;
    vif.msix_en = '0;
    vif.msix_fmask = '0;
    vif.ats_en = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "first_proof";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    noise = new(vif, "windows.log");
    for (int f = 0; f < CM_NFUNC; f++) guest[f] = new(ctrl, f);
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "first_proof": test_first_proof();
      "random_all": test_random_all();
      "reset_mid_traffic": test_reset_mid_traffic();
      "read_bound": test_read_bound();
      "read_bound_edge": test_read_bound_edge();
      "read_bound_edge_stall": test_read_bound_edge(1);
      "read_bound_stall": test_read_bound_stall();
      "read_bound_cred1": test_read_bound_cred1();
      "credit_starved": test_random_all(1);
      "throughput": test_throughput();
      "fairness": test_fairness();
      "idle_release": test_idle_release();
      "seed_basic": test_seed_basic();
      "seed_bound": test_seed_bound();
      "seed_failed": test_seed_failed();
      "seed_wanted": test_seed_wanted();
      "seed_ring": test_seed_ring();
      "seed_flr": test_seed_flr();
      "seed_second": test_seed_second();
      "seed_ded": test_seed_ded();
      "seed_throughput": test_seed_throughput();
      "seed_refusal_wait": test_seed_refusal_wait();
      "seed_overlap": test_seed_overlap();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (seeds_on) begin
      seeds.final_checks();
      seeds.summary();
      test_errors += seeds.errors;
    end
    ctrl.final_checks();
    noise.close();
    $display("summary: test %s, %0d cycles, %0d windows logged, %0d guest requests", test_name,
             vif.cycle, noise.windows_logged, ctrl.tlps_sent);
    ctrl.summary();
    if (ctrl.errors + test_errors > 0)
      $fatal(1, "test %s failed: %0d mismatches", test_name, ctrl.errors + test_errors);
    $display("test %s passed", test_name);
    $finish;
  end
endmodule
