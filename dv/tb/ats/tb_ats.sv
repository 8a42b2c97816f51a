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
  cm_xlat_agent  agent;
  cm_guest       guest       [CM_NFUNC];
  cm_ring_guest  ring        [CM_NFUNC];
  string         test_name;
  longint        max_cycles;
  int            test_errors;
  bit            traffic_on;
  bit            flr_expected[CM_NFUNC];
  int            expect_fd;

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
      agent.run();
    join_none
  endtask

  task automatic apply_reset(int cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Posted and completion credits both limited, returned after random delays
  task automatic ring_credits();
    ctrl.random_credits();
    ctrl.credit_inf[CRED_PH] = 0;
    ctrl.credit_inf[CRED_PD] = 0;
    ctrl.credit_init[CRED_PH] = $urandom_range(32, 4);
    ctrl.credit_init[CRED_PD] = $urandom_range(128, 16);
    ctrl.tx_ready_pct = $urandom_range(95, 70);
    $display("%s: posted credits %0d header %0d data, tx_ready %0d%%, %s", test_name,
             ctrl.credit_init[CRED_PH], ctrl.credit_init[CRED_PD], ctrl.tx_ready_pct,
             ctrl.credit_text());
  endtask

  task automatic boot(bit [15:0] pf);
    set_sideband(1, CM_NVF, pf, 16'h0001, 16'h0001);
    start_env();
    apply_reset(20);
    repeat (40) @(posedge clk);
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

  task automatic wait_healthy(int timeout);
    bit [31:0] states;
    longint start = vif.cycle;
    bit healthy = 0;
    while (!healthy && vif.cycle < start + timeout) begin
      read_reg(0, CM_SRC_STATE, states);
      healthy = 1;
      for (int s = 0; s < CM_NSRC; s++) if (states[2*s+:2] != CM_SRC_HEALTHY) healthy = 0;
      if (!healthy) repeat (100) @(posedge clk);
    end
    check(healthy, $sformatf("sources not healthy after %0d cycles (SRC_STATE %h)", timeout, states
          ));
  endtask

  // A value below the minimum stores the minimum
  task automatic set_timeout(int cycles);
    write_reg(0, CM_ATC_TIMEOUT, 32'(cycles));
    agent.timeout = cycles < CM_ATC_TIMEOUT_MIN ? CM_ATC_TIMEOUT_MIN : cycles;
  endtask

  // FLR
  task automatic flr(int f);
    longint start;
    ref_model.flr_begin(f);
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    while (!vif.flr_done[f] && vif.cycle < start + 20000) @(posedge clk);
    check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
    check(vif.cycle - start <= 4000, $sformatf(
          "flr_done[%0d] %0d cycles after flr_req", f, vif.cycle - start));
    flr_expected[f] = 1;
    vif.flr_req[f] <= 1'b0;
    repeat (2) @(posedge clk);
    flr_expected[f] = 0;
    ref_model.flr_end(f);
  endtask

  // RINGS
  task automatic ats_ring(int f, int size_k, int threshold);
    vif.msix_en[f] = 1'b1;
    ring[f].program_msix();
    ring[f].setup(size_k, threshold);
    vif.ats_en[f] = 1'b1;
    ring[f].enable();
  endtask

  task automatic wait_entries(int f, longint count, int timeout, string what);
    longint start = vif.cycle;
    while (host.ring[f].entries < count && vif.cycle < start + timeout) @(posedge clk);
    check(host.ring[f].entries >= count, $sformatf(
          "%s: VF %0d has %0d entries after %0d cycles, %0d expected",
          what,
          f,
          host.ring[f].entries,
          timeout,
          count
          ));
  endtask

  task automatic wait_messages(int f, int v, longint count, int timeout, string what);
    longint start = vif.cycle;
    while (host.msix[f].messages[v] < count && vif.cycle < start + timeout) @(posedge clk);
    check(host.msix[f].messages[v] >= count, $sformatf(
          "%s: function %0d vector %0d has %0d messages after %0d cycles, %0d expected",
          what,
          f,
          v,
          host.msix[f].messages[v],
          timeout,
          count
          ));
  endtask

  task automatic wait_invals(int f, int timeout, string what);
    longint start = vif.cycle;
    while (agent.outstanding_invals(f) > 0 && vif.cycle < start + timeout) @(posedge clk);
    check(agent.outstanding_invals(f) == 0, $sformatf(
          "%s: %0d invalidates of function %0d open after %0d cycles",
          what,
          agent.outstanding_invals(
              f
          ),
          f,
          timeout
          ));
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

  task automatic register_loop(int f, int max_gap);
    cm_req r;
    while (traffic_on) begin
      bit [15:0] off = ring_regs[$urandom_range($size(ring_regs)-1)];
      if ($urandom_range(3) == 0) off = 4 * $urandom_range(CM_FN_MSGS / 4);
      guest[f].reg_read(off, $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  // Sources go quiet, the rings drain and the last write-backs arrive
  task automatic quiesce(int timeout);
    longint start = vif.cycle;
    longint last_change = vif.cycle;
    longint seen = host.log.size();
    traffic_on = 0;
    agent.inval_gap = 0;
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
    cm_ring_state st = host.ring[f];
    read_reg(f, CM_RING_ENTRIES, value);
    check(value == st.stat_entries, $sformatf(
          "VF %0d RING_ENTRIES %0d, host received %0d entries", f, value, st.stat_entries));
    read_reg(f, CM_RING_WBS, value);
    check(value == st.stat_wbs, $sformatf(
          "VF %0d RING_WBS %0d, host received %0d write-backs", f, value, st.stat_wbs));
    read_reg(f, CM_RING_MSGS, value);
    check(value == st.stat_requests, $sformatf(
          "VF %0d RING_MSGS %0d, the model expects %0d requests", f, value, st.stat_requests));
    read_reg(f, CM_FN_MSGS, value);
    check(value == host.msix[f].total(), $sformatf(
          "VF %0d FN_MSGS %0d, host received %0d messages", f, value, host.msix[f].total()));
  endtask

  // Translation counters against the agent's counts, with nothing in flight
  task automatic atc_counters(longint faults);
    bit [31:0] value;
    read_reg(0, CM_ATC_REQS, value);
    check(value == agent.requests_seen, $sformatf(
          "ATC_REQS %0d, the host saw %0d requests", value, agent.requests_seen));
    read_reg(0, CM_ATC_INVALS, value);
    check(value == agent.inval_cpls, $sformatf(
          "ATC_INVALS %0d, the host saw %0d invalidate completions", value, agent.inval_cpls));
    read_reg(0, CM_ATC_FAULTS, value);
    if (faults >= 0)
      check(value == faults, $sformatf("ATC_FAULTS %0d, %0d faults answered", value, faults));
    read_reg(0, CM_ATC_MISSES, value);
    $display("%s: ATC_REQS %0d, ATC_MISSES %0d", test_name, agent.requests_seen, value);
  endtask

  `include "ats_tests.svh"

  // MAIN
  initial begin
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    vif.flr_req = '0;
    vif.bus_master_en = '1;
    vif.msix_en = '0;
    vif.msix_fmask = '0;
    vif.ats_en = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ats_basic";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    host = ctrl.host_mem;
    agent = new(vif, ref_model, host);
    ctrl.host_agent = agent;
    noise = new(vif, "windows.log");
    expect_fd = $fopen("ring_expect.txt", "w");
    for (int f = 0; f < CM_NFUNC; f++) begin
      guest[f] = new(ctrl, f);
      if (f > 0) ring[f] = new(guest[f], host);
    end
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "ats_basic": test_ats_basic();
      "ats_cross": test_ats_cross();
      "ats_wrap_fault": test_ats_wrap_fault();
      "ats_dr1": test_ats_dr1();
      "ats_dr2": test_ats_dr2();
      "ats_dr10": test_ats_dr10();
      "ats_r2": test_ats_r2();
      "ats_r4": test_ats_r4();
      "ats_throughput": test_ats_throughput();
      "ats_random": test_ats_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    traffic_on = 0;
    wait_idle(8000);
    repeat (2 * CM_WINDOW_SAMPLES + 100) @(posedge clk);
    ctrl.final_checks();
    noise.close();
    $fclose(expect_fd);
    $display("summary: test %s, %0d cycles, %0d checks failed", test_name, vif.cycle, test_errors);
    ctrl.summary();
    if (ctrl.errors + test_errors > 0)
      $fatal(1, "test %s failed: %0d mismatches", test_name, ctrl.errors + test_errors);
    $display("test %s passed", test_name);
    $finish;
  end
endmodule
