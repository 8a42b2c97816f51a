`timescale 1ns / 1ps

`include "paths.svh"

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  localparam int SRC_ALL = 4'hF;

  cm_ref_model ref_model;
  cm_ctrl_model ctrl;
  cm_noise_model noise;
  cm_host_mem host;
  cm_xlat_agent agent;  // only in the tests with ATS on
  cm_guest guest[CM_NFUNC];
  cm_ring_guest ring[CM_NFUNC];
  string test_name;
  longint max_cycles;
  int test_errors;
  int expect_fd;
  bit traffic_on;
  bit reading[CM_NFUNC];
  bit flr_expected[CM_NFUNC];
  longint flr_start_at[CM_NFUNC];
  longint flr_done_at[CM_NFUNC];
  longint rx_open_at;  // first cycle with rx_ready high after the last reset
  cm_req flr_reads[$];  // reads that must be answered before flr_done
  int open_at_done;  // of those, still unanswered when flr_done was seen
  int dirty_at_req;  // nonzero words in the pool of a reset VF at flr_req
  bit rx_was_open;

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

  // PORT MONITORS
  // flr_done only answers a request and falls one cycle after it
  always @(posedge clk) begin
    if (vif.rst_n === 1'b1) begin
      for (int f = 0; f < CM_NFUNC; f++) begin
        if (vif.flr_done[f] && !vif.flr_req[f] && !flr_expected[f])
          check(0, $sformatf("flr_done[%0d] high without its request", f));
      end
    end
  end

  // Nothing is offered or accepted while rst_n is low. The edge at cycle 0 is
  // skipped because the simulator may lay the random start state over the
  // reset that fell just before it.
  always @(posedge clk) begin
    if (vif.rst_n === 1'b0 && vif.cycle > 0) begin
      check(!vif.rx_ready && !vif.rx_np_ok && !vif.tx_valid && !vif.err_valid && vif.flr_done == 0,
            $sformatf(
            "port active in reset: rx_ready %b rx_np_ok %b tx_valid %b err_valid %b flr_done %h",
            vif.rx_ready,
            vif.rx_np_ok,
            vif.tx_valid,
            vif.err_valid,
            vif.flr_done
            ));
      rx_was_open = 0;
    end else if (vif.rst_n === 1'b1 && !rx_was_open && vif.rx_ready) begin
      rx_was_open = 1;
      rx_open_at  = vif.cycle;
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
    if (agent != null)
      fork
        agent.run();
      join_none
  endtask

  task automatic apply_reset(int cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
    @(posedge clk);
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

  task automatic expect_line(string line);
    $fdisplay(expect_fd, "%s", line);
  endtask

  task automatic cut_pools(int first, int last);
    for (int f = first; f <= last; f++)
      expect_line($sformatf("CUT %0d %0d %0d", ctrl.epoch, f, vif.cycle));
  endtask

  // Posted and completion credits both limited, returned after random delays
  task automatic random_credits();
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

  // Posted credits come back no earlier than a given cycle, so posted TLPs
  // queue inside the block while completions still flow
  bit     posted_hold;
  longint posted_hold_until;

  always @(posedge clk) begin
    if (posted_hold)
      foreach (ctrl.returns[i])
      if ((ctrl.returns[i].kind == CRED_PH || ctrl.returns[i].kind == CRED_PD) &&
          ctrl.returns[i].due < posted_hold_until)
        ctrl.returns[i].due = posted_hold_until;
  end

  task automatic hold_posted(longint last_cycle);
    posted_hold_until = last_cycle;
    posted_hold = 1;
  endtask

  task automatic release_posted();
    posted_hold = 0;
    foreach (ctrl.returns[i])
      if (ctrl.returns[i].kind == CRED_PH || ctrl.returns[i].kind == CRED_PD)
        ctrl.returns[i].due = vif.cycle + $urandom_range(ctrl.return_max, ctrl.return_min);
  endtask

  // REGISTER ACCESS
  // The shared model checks the value too; the test also gets it
  // The test judges this read itself and the shared model only its header
  task automatic take_over(cm_req r);
    bit [25:0] k;
    while (r.arrival == 0 && !r.dropped) @(negedge clk);
    k = ctrl.key(r.rid, r.tag);
    if (ctrl.outstanding.exists(k) && ctrl.outstanding[k].req == r) begin
      cm_expect e = ctrl.outstanding[k];
      e.window    = 0;
      e.reg_mask  = '{0, 0};
      e.reg_max   = '{-1, -1};
      e.host_read = '{0, 0};
    end
  endtask

  task automatic read_own(int f, bit [15:0] off, output bit [31:0] value);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    take_over(r);
    wait_done(r, 4000);
    value = r.first_dw;
  endtask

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

  task automatic set_weight(int f, int weight);
    write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'(CM_CAP_DEF) << CM_POOL_CFG_CAP_LO) | 32'(weight));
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

  task automatic set_sources(bit [3:0] mask, int valid_pct);
    for (int s = 0; s < CM_NSRC; s++) if (mask[s]) noise.source[s].valid_pct = valid_pct;
  endtask

  // POOL CONTENTS
  function automatic bit [CM_ECC_W-1:0] pool_peek(int bank, int addr);
    case (bank)
      0: return `CM_PATH_POOL_WORD(0, addr);
      1: return `CM_PATH_POOL_WORD(1, addr);
      2: return `CM_PATH_POOL_WORD(2, addr);
      3: return `CM_PATH_POOL_WORD(3, addr);
      4: return `CM_PATH_POOL_WORD(4, addr);
      5: return `CM_PATH_POOL_WORD(5, addr);
      6: return `CM_PATH_POOL_WORD(6, addr);
      7: return `CM_PATH_POOL_WORD(7, addr);
      default: return `CM_PATH_POOL_WORD(8, addr);
    endcase
  endfunction

  // A zeroized pool holds zero words, whose SECDED check bits are zero too
  function automatic int pool_nonzero(int f);
    int count = 0;
    for (int w = 0; w < CM_POOL_WORDS; w++)
    if (pool_peek(f / CM_BANK_FUNCS, (f % CM_BANK_FUNCS) * CM_POOL_WORDS + w) !== '0) count++;
    return count;
  endfunction

  // FLR
  // Samples the pool in the cycle flr_done is seen, before any refill can land
  task automatic flr(int f, output longint latency, input int limit = 4000);
    longint start;
    if (f == 0) cut_pools(0, CM_NVF);
    else cut_pools(f, f);
    ref_model.flr_begin(f);
    dirty_at_req = pool_nonzero(f);
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    flr_start_at[f] = start;
    while (!vif.flr_done[f] && vif.cycle < start + 20000) @(posedge clk);
    latency = vif.cycle - start;
    flr_done_at[f] = vif.cycle;
    check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
    check(latency <= limit, $sformatf("flr_done[%0d] %0d cycles after flr_req", f, latency));
    open_at_done = 0;
    foreach (flr_reads[i]) if (!flr_reads[i].done) open_at_done++;
    for (int g = (f == 0 ? 0 : f); g <= (f == 0 ? CM_NVF : f); g++) begin
      int dirty = pool_nonzero(g);
      check(dirty == 0, $sformatf(
            "pool of function %0d holds %0d nonzero words at flr_done[%0d]", g, dirty, f));
    end
    flr_expected[f] = 1;
    vif.flr_req[f] <= 1'b0;
    repeat (2) @(posedge clk);
    check(!vif.flr_done[f], $sformatf("flr_done[%0d] still high a cycle after flr_req fell", f));
    flr_expected[f] = 0;
    ref_model.flr_end(f);
  endtask

  // Posted TLPs of function f that reached the host at or after a cycle
  function automatic int posted_since(int f, longint cycle);
    int count = 0;
    foreach (host.log[i]) if (host.log[i].func == f && host.log[i].cycle >= cycle) count++;
    return count;
  endfunction

  function automatic int entries_since(int f, longint cycle);
    int count = 0;
    foreach (host.log[i])
    if (host.log[i].func == f && host.log[i].kind == HOST_ENTRY && host.log[i].cycle >= cycle)
      count++;
    return count;
  endfunction

  task automatic send_during_reset(int f);
    cm_req r;
    guest[f].reg_read(CM_FN_ID, 1, r);
    guest[f].window_read(4, r);
    guest[f].reg_write(CM_RING_THRESH, 32'h5);
    guest[f].reg_read(CM_RING_PROD, 1, r);
  endtask

  // Function and ring registers, table and PBA against their reset values
  task automatic expect_reset_state(int f, string what);
    bit [15:0] offsets[] = '{
        CM_FN_LEVEL,
        CM_FN_DED,
        CM_FN_WORDS,
        CM_FN_READS,
        CM_FN_BUSY,
        CM_FN_HELD,
        CM_FN_MSGS,
        CM_PBA_LO,
        CM_PBA_HI
    };
    bit [15:0] ring_offsets[] = '{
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
    bit [31:0] value;
    foreach (offsets[i]) begin
      read_reg(f, offsets[i], value);
      check(value == 0, $sformatf(
            "%s: function %0d register %h reads %h, reset value 0", what, f, offsets[i], value));
    end
    for (int v = 0; v < 2; v++) begin
      for (int w = 0; w < 4; w++) begin
        bit [15:0] off = CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES + 4 * w);
        read_reg(f, off, value);
        check(value == (w == 3 ? 32'h1 : 32'h0), $sformatf(
              "%s: function %0d vector %0d table DW%0d reads %h", what, f, v, w, value));
      end
    end
    if (f == 0) return;
    foreach (ring_offsets[i]) begin
      bit [31:0] reset_value = ring_offsets[i] == CM_RING_SIZE ? 32'd6 : 32'd0;
      read_reg(f, ring_offsets[i], value);
      check(value == reset_value, $sformatf(
            "%s: VF %0d register %h reads %h, reset value %h",
            what,
            f,
            ring_offsets[i],
            value,
            reset_value
            ));
    end
  endtask

  // TRAFFIC
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      guest[f].window_read($urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  // 16-DW reads back to back, up to the function's held-read limit outstanding
  task automatic saturate(int f);
    cm_req r;
    while (reading[f]) guest[f].window_read(CM_RD_MAX_DW, r);
  endtask

  task automatic start_reading(int f);
    guest[f].max_inflight = CM_HRT_LIMIT_DEF;
    reading[f] = 1;
    fork
      automatic int g = f;
      saturate(g);
    join_none
  endtask

  // Reads that the models judge as they complete
  task automatic register_loop(int f, int max_gap);
    cm_req r;
    bit [15:0] offsets[] = '{
        CM_RING_PROD,
        CM_RING_STATUS,
        CM_RING_ENTRIES,
        CM_RING_WBS,
        CM_RING_MSGS,
        CM_RING_CTRL,
        CM_FN_MSGS,
        CM_FN_ID,
        CM_PBA_LO
    };
    while (traffic_on) begin
      guest[f].reg_read(offsets[$urandom_range($size(offsets)-1)], $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic start_ring(int f, int k, int threshold, bit mask0 = 0);
    ring[f].setup(k, threshold);
    ring[f].program_msix(mask0, 0);
    ring[f].enable();
    fork
      automatic int g = f;
      ring[g].run(1 << 40);
    join_none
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

  // Sources go quiet, rings and reads drain and the last write-backs arrive
  task automatic quiesce(int timeout);
    longint start = vif.cycle;
    longint last_change = vif.cycle;
    longint seen = host.log.size();
    traffic_on = 0;
    foreach (reading[f]) reading[f] = 0;
    foreach (ring[f]) if (ring[f] != null) ring[f].running = 0;
    if (agent != null) agent.inval_gap = 0;
    set_sources(SRC_ALL, 0);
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

  // Entropy bytes that reached function f in [start, stop): window payloads and entries
  function automatic longint delivered(int f, longint start, longint stop);
    longint bytes = 0;
    foreach (ref_model.window_log[i]) begin
      cm_expect e = ref_model.window_log[i];
      if (e.seen && e.req.func == f && e.first_cycle >= start && e.first_cycle < stop)
        bytes += e.bytes;
    end
    foreach (host.log[i])
    if (host.log[i].func == f && host.log[i].kind == HOST_ENTRY && host.log[i].cycle >= start &&
        host.log[i].cycle < stop)
      bytes += 64;
    return bytes;
  endfunction

  `include "recovery_tests.svh"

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "flr_steps";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    host = ctrl.host_mem;
    if (test_name == "flr_inflight_ats") begin
      agent = new(vif, ref_model, host);
      ctrl.host_agent = agent;
    end
    noise = new(vif, "windows.log");
    expect_fd = $fopen("recovery_expect.txt", "w");
    for (int f = 0; f < CM_NFUNC; f++) begin
      guest[f] = new(ctrl, f);
      if (f > 0) ring[f] = new(guest[f], host);
    end
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "flr_steps": test_flr_steps();
      "flr_steps_pf": test_flr_steps_pf();
      "flr_refill": test_flr_refill();
      "flr_share": test_flr_share(0);
      "flr_share_pf": test_flr_share(1);
      "reset_traffic": test_reset_traffic();
      "recover_rings": test_recover_rings();
      "zeroize_rings": test_zeroize_rings();
      "flr_wb": test_flr_wb();
      "flr_inflight": test_flr_inflight(0);
      "flr_inflight_ats": test_flr_inflight(1);
      "flr_mission": test_flr_mission();
      "wb_queued": test_wb_queued();
      "msix_early": test_msix_early();
      "wb_stuck": test_wb_stuck();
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
