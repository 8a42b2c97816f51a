`timescale 1ns / 1ps

`include "paths.svh"

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  cm_ref_model   ref_model;
  cm_ctrl_model  ctrl;
  cm_noise_model noise;
  cm_host_mem    host;
  cm_guest       guest       [CM_NFUNC];
  cm_ring_guest  ring        [CM_NFUNC];
  string         test_name;
  longint        max_cycles;
  int            test_errors;
  bit            traffic_on;
  bit            flr_expected[CM_NFUNC];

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

  // flr_done only answers a request and falls one cycle after it
  always @(posedge clk) begin
    if (vif.rst_n === 1'b1) begin
      for (int f = 0; f < CM_NFUNC; f++) begin
        if (vif.flr_done[f] && !vif.flr_req[f] && !flr_expected[f])
          check(0, $sformatf("flr_done[%0d] high without its request", f));
      end
    end
  end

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
    while (!ctrl.idle() && vif.cycle < start + timeout) @(posedge clk);
    check(ctrl.idle(), $sformatf("traffic still in flight %0d cycles after the drain began", timeout
          ));
  endtask

  // REGISTER ACCESS
  // The shared model checks the value too; the test also gets it
  task automatic read_reg(int f, bit [15:0] off, output bit [31:0] value);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    wait_done(r, 4000);
    value = r.first_dw;
  endtask

  // The controller model picks posted or non-posted at random, so a write
  // that a later read depends on is sent alone
  task automatic write_reg(int f, bit [15:0] off, bit [31:0] data);
    guest[f].reg_write(off, data);
    while (ctrl.p_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic settle_writes();
    while (ctrl.p_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic int src_state(bit [31:0] states, int s);
    return states[2*s+:2];
  endfunction

  task automatic wait_healthy(bit [3:0] mask, int timeout);
    bit [31:0] states;
    longint start = vif.cycle;
    bit healthy = 0;
    while (!healthy && vif.cycle < start + timeout) begin
      read_reg(0, CM_SRC_STATE, states);
      healthy = 1;
      for (int s = 0; s < CM_NSRC; s++)
      if (mask[s] && src_state(states, s) != CM_SRC_HEALTHY) healthy = 0;
      if (!healthy) repeat (100) @(posedge clk);
    end
    check(healthy, $sformatf(
          "sources %b not healthy after %0d cycles (SRC_STATE %h)", mask, timeout, states));
  endtask

  // FLR
  task automatic flr(int f, output longint latency);
    longint start;
    ref_model.flr_begin(f);
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    while (!vif.flr_done[f] && vif.cycle < start + 20000) @(posedge clk);
    latency = vif.cycle - start;
    check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
    check(latency <= 4000, $sformatf("flr_done[%0d] %0d cycles after flr_req", f, latency));
    flr_expected[f] = 1;
    vif.flr_req[f] <= 1'b0;
    repeat (2) @(posedge clk);
    check(!vif.flr_done[f], $sformatf("flr_done[%0d] still high a cycle after flr_req fell", f));
    flr_expected[f] = 0;
    ref_model.flr_end(f);
  endtask

  // TRAFFIC
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      guest[f].window_read($urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  bit [15:0] ring_regs[] = '{
      CM_RING_BASE_LO,
      CM_RING_BASE_HI,
      CM_RING_SIZE,
      CM_RING_CTRL,
      CM_RING_CONS,
      CM_RING_PROD,
      CM_RING_WB_LO,
      CM_RING_WB_HI,
      CM_RING_THRESH,
      CM_RING_STATUS,
      CM_RING_FAULT_LO,
      CM_RING_FAULT_HI,
      CM_RING_ENTRIES,
      CM_RING_WBS,
      CM_RING_MSGS,
      CM_RING_DISCARDS,
      CM_RING_SHUTDOWNS
  };

  // Reads that the models judge as they complete
  task automatic register_loop(int f, int max_gap);
    cm_req r;
    while (traffic_on) begin
      int pick = $urandom_range(9);
      bit [15:0] off;
      if (pick < 6) off = ring_regs[$urandom_range($size(ring_regs)-1)];
      else if (pick < 8) off = 4 * $urandom_range(CM_FN_MSGS / 4);
      else off = CM_REGION_MSIX + 16'(4 * $urandom_range(7));
      guest[f].reg_read(off, $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic ring_loop(int f, longint stop_cycle);
    ring[f].run(stop_cycle);
  endtask

  // Sources go quiet, the rings drain and the last write-backs arrive
  task automatic quiesce(int timeout);
    longint start = vif.cycle;
    longint last_change = vif.cycle;
    longint seen = host.log.size();
    traffic_on = 0;
    foreach (ring[f]) if (ring[f] != null) ring[f].running = 0;
    for (int s = 0; s < CM_NSRC; s++) noise.source[s].valid_pct = 0;
    while (vif.cycle < last_change + 3000 && vif.cycle < start + timeout) begin
      @(posedge clk);
      if (host.log.size() != seen) begin
        seen = host.log.size();
        last_change = vif.cycle;
      end
    end
    check(vif.cycle < start + timeout, $sformatf("ring writes still arriving %0d cycles on", timeout
          ));
    wait_idle(8000);
  endtask

  // Counters against the host's counts, with nothing in flight
  task automatic ring_counters(int f);
    bit [31:0] value;
    bit [31:0] discards;
    bit [31:0] words;
    cm_ring_state st = host.ring[f];
    foreach (ring_regs[i]) read_reg(f, ring_regs[i], value);
    read_reg(f, CM_FN_MSGS, value);
    check(value == host.msix[f].total(), $sformatf(
          "VF %0d FN_MSGS %0d, host received %0d messages", f, value, host.msix[f].total()));
    read_reg(f, CM_RING_ENTRIES, value);
    check(value == st.stat_entries, $sformatf(
          "VF %0d RING_ENTRIES %0d, host received %0d entries", f, value, st.stat_entries));
    read_reg(f, CM_RING_WBS, value);
    check(value == st.stat_wbs, $sformatf(
          "VF %0d RING_WBS %0d, host received %0d write-backs", f, value, st.stat_wbs));
    read_reg(f, CM_RING_MSGS, value);
    check(value == st.stat_requests, $sformatf(
          "VF %0d RING_MSGS %0d, the model expects %0d requests", f, value, st.stat_requests));
    read_reg(f, CM_RING_SHUTDOWNS, value);
    check(value == st.stat_shutdowns, $sformatf(
          "VF %0d RING_SHUTDOWNS %0d, host saw %0d", f, value, st.stat_shutdowns));
    read_reg(f, CM_RING_DISCARDS, discards);
    if (!st.discards_open)
      check(discards == st.ded_discards, $sformatf(
            "VF %0d RING_DISCARDS %0d, %0d double-error entries injected",
            f,
            discards,
            st.ded_discards
            ));
    else
      check(discards >= st.ded_discards, $sformatf(
            "VF %0d RING_DISCARDS %0d, below the %0d double-error entries injected",
            f,
            discards,
            st.ded_discards
            ));

    // Every granted word left in a window completion or an entry, or was discarded
    $display("%s: VF %0d %0d entries, %0d write-backs, %0d message requests, %0d discards",
             test_name, f, st.stat_entries, st.stat_wbs, st.stat_requests, discards);
    read_reg(f, CM_FN_WORDS, words);
    check(words == ref_model.words_seen[f] + 16 * (st.stat_entries + discards), $sformatf(
          "VF %0d FN_WORDS %0d, window words %0d, entries %0d, discards %0d",
          f,
          words,
          ref_model.words_seen[f],
          st.stat_entries,
          discards
          ));
  endtask

  `include "ring_tests.svh"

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ring_basic";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    host = ctrl.host_mem;
    noise = new(vif, "windows.log");
    expect_fd = $fopen("ring_expect.txt", "w");
    for (int f = 0; f < CM_NFUNC; f++) begin
      guest[f] = new(ctrl, f);
      if (f > 0) ring[f] = new(guest[f], host);
    end
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "ring_basic": test_ring_basic();
      "ring_full": test_ring_full();
      "ring_shutdown": test_ring_shutdown();
      "ring_mixed": test_ring_mixed();
      "ring_throughput": test_ring_throughput();
      "msix_table": test_msix_table();
      "ring_ded": test_ring_ded();
      "ring_min_cap": test_ring_min_cap();
      "ring_zeroize": test_ring_zeroize();
      "ring_stress": test_ring_stress();
      "ring_wb_drop": test_ring_wb_drop();
      "ring_wb_count": test_ring_wb_count();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    traffic_on = 0;
    wait_idle(8000);

    // The noise log holds whole windows only, so run on until every window a
    // delivered digest could come from is complete
    repeat (2 * CM_WINDOW_SAMPLES + 100) @(posedge clk);
    ctrl.final_checks();
    noise.close();
    $fclose(expect_fd);
    $display("summary: test %s, %0d cycles, %0d windows logged, %0d checks failed", test_name,
             vif.cycle, noise.windows_logged, test_errors);
    ctrl.summary();
    if (ctrl.errors + test_errors > 0)
      $fatal(1, "test %s failed: %0d mismatches", test_name, ctrl.errors + test_errors);
    $display("test %s passed", test_name);
    $finish;
  end
endmodule
