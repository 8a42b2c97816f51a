`timescale 1ns / 1ps

`include "paths.svh"

// Named after the shared bench so that the fault-injection paths resolve. Each
// test compiles alone.
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  `include "cm_health.vh"

  localparam int SRC_ALL = 4'hF;

  typedef struct {
    longint     cycle;
    int         func;
    int         kind;
    bit         hdr_valid;
    bit         overflow;
    bit [127:0] hdr;
  } err_record_t;

  cm_ref_model   ref_model;
  cm_ctrl_model  ctrl;
  cm_noise_model noise;
  cm_guest       guest          [CM_NFUNC];
  string         test_name;
  longint        max_cycles;
  int            test_errors;
  int            expect_fd;
  bit            err_hold;
  bit            traffic_on;
  int            internal_errors[int];  // func * 8 + type
  bit            flr_expected   [CM_NFUNC];
  longint        flr_start_at   [CM_NFUNC];
  longint        flr_done_at    [CM_NFUNC];

  err_record_t   err_log        [       $];
  cm_req         watched        [       $];  // completion cycle recorded
  longint        watched_done   [       $];
  longint        flip_cycle;

  // WATCHDOG
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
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

  always @(posedge clk) begin
    foreach (watched[i]) if (watched_done[i] == 0 && watched[i].done) watched_done[i] = vif.cycle;
  end

  function automatic void watch(cm_req r);
    watched.push_back(r);
    watched_done.push_back(0);
  endfunction

  function automatic longint done_cycle(cm_req r);
    foreach (watched[i]) begin
      if (watched[i] == r) return (watched_done[i] == 0 && r.done) ? vif.cycle : watched_done[i];
    end
    return 0;
  endfunction

  // ERROR PORT
  task automatic err_loop();
    forever begin
      @(posedge clk);
      if (!vif.rst_n) begin
        vif.err_ready <= 1'b0;
        continue;
      end
      vif.err_ready <= !err_hold;
      if (vif.err_valid && vif.err_ready) begin
        err_record_t rec;
        rec.cycle = vif.cycle;
        rec.func = vif.err_func;
        rec.kind = vif.err_type;
        rec.hdr_valid = vif.err_hdr_valid;
        rec.overflow = vif.err_overflow;
        rec.hdr = vif.err_hdr;
        err_log.push_back(rec);
        if (!rec.hdr_valid && !rec.overflow && rec.kind >= CM_ERR_CORR_INT)
          internal_errors[rec.func*8+rec.kind]++;
        ctrl.check_err();
      end
    end
  endtask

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
      err_loop();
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

  // The test checks this request's payload itself. The shared model then only
  // checks the completion header and keeps the first payload DW.
  task automatic take_over(cm_req r);
    bit [25:0] k;
    while (r.arrival == 0 && !r.dropped) @(negedge clk);
    k = ctrl.key(r.rid, r.tag);
    if (ctrl.outstanding.exists(k) && ctrl.outstanding[k].req == r) begin
      cm_expect e = ctrl.outstanding[k];
      e.window   = 0;
      e.reg_mask = '{0, 0};
      e.reg_max  = '{-1, -1};
    end
  endtask

  task automatic read_reg(int f, bit [15:0] off, output bit [31:0] value);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    take_over(r);
    wait_done(r, 4000);
    value = r.first_dw;
  endtask

  // The shared controller picks posted or non-posted at random, so a write is
  // sent alone to keep RX order
  task automatic write_reg(int f, bit [15:0] off, bit [31:0] data);
    guest[f].reg_write(off, data);
    while (ctrl.p_queue.size() > 0) @(posedge clk);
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
      for (int s = 0; s < CM_NSRC; s++) begin
        if (mask[s] && src_state(states, s) != CM_SRC_HEALTHY) healthy = 0;
      end
      if (!healthy) repeat (100) @(posedge clk);
    end
    check(healthy, $sformatf(
          "sources %b not healthy after %0d cycles (SRC_STATE %h)", mask, timeout, states));
    $display("sources %b healthy at cycle %0d", mask, vif.cycle);
  endtask

  task automatic set_sources(bit [3:0] mask, int valid_pct);
    for (int s = 0; s < CM_NSRC; s++) if (mask[s]) noise.source[s].valid_pct = valid_pct;
  endtask

  task automatic expect_line(string line);
    $fdisplay(expect_fd, "%s", line);
  endtask

  task automatic window_read(int f, int len, output cm_req r);
    guest[f].window_read(len, r);
  endtask

  // Held reads of one function while traffic_on is set
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      window_read(f, $urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  // Keeps one function active with a 2-DW read every period cycles
  task automatic keep_active(int f, int period, longint stop_cycle);
    cm_req r;
    while (vif.cycle < stop_cycle) begin
      window_read(f, 2, r);
      repeat (period) @(posedge clk);
    end
  endtask

  function automatic bit reset_flagged_empty(bit [31:0] h);
    return h[CM_EH_RESET] && h[7:0] == 0 && !h[CM_EH_BUSY] && !h[CM_EH_EXPIRED];
  endfunction

  // POOL FAULTS
  task automatic pool_flip(int bank, int addr, bit [CM_ECC_W-1:0] mask);
    case (bank)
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
  endtask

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

  function automatic int pool_addr(int f, int word);
    return (f % CM_BANK_FUNCS) * CM_POOL_WORDS + word;
  endfunction

  // Flips bits of one word of f's region once the refill has written its last
  // word, old_word a waiting read can fetch it. Polled each half cycle because
  // the bank index of the path must be a constant. The cycle is returned in
  // flip_cycle rather than through a ref argument, which Verilator refuses in a
  // forked task.
  task automatic flip_on_refill(int f, int trigger_word, int word, bit [CM_ECC_W-1:0] mask);
    bit [CM_ECC_W-1:0] old_word = pool_peek(f / CM_BANK_FUNCS, pool_addr(f, trigger_word));
    for (int i = 0; i < 12000; i++) begin
      @(clk);
      if (pool_peek(f / CM_BANK_FUNCS, pool_addr(f, trigger_word)) !== old_word) begin
        pool_flip(f / CM_BANK_FUNCS, pool_addr(f, word), mask);
        flip_cycle = vif.cycle;
        return;
      end
    end
    flip_cycle = -1;
  endtask

  // FLR
  task automatic cut_pools(int first, int last);
    for (int f = first; f <= last; f++)
      expect_line($sformatf("CUT %0d %0d %0d", ctrl.epoch, f, vif.cycle));
  endtask

  task automatic flr(int f, output longint latency);
    longint start;
    if (f == 0) cut_pools(0, CM_NVF);
    else cut_pools(f, f);
    ref_model.flr_begin(f);
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    flr_start_at[f] = start;
    while (!vif.flr_done[f] && vif.cycle < start + 20000) @(posedge clk);
    latency = vif.cycle - start;
    flr_done_at[f] = vif.cycle;
    check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
    check(latency <= 4000, $sformatf("flr_done[%0d] %0d cycles after flr_req", f, latency));
    flr_expected[f] = 1;
    vif.flr_req[f] <= 1'b0;
    repeat (2) @(posedge clk);
    check(!vif.flr_done[f], $sformatf("flr_done[%0d] still high a cycle after flr_req fell", f));
    flr_expected[f] = 0;
    ref_model.flr_end(f);
  endtask

  // SOURCE PATTERNS
  // Makes sample 1,024 of window index of source s end a run of exactly the
  // repetition cutoff. The noise model draws a sample at each rising edge, so
  // its knobs are set on falling edges.
  task automatic fail_last_sample(int s, int index);
    longint start = longint'(index) * CM_WINDOW_SAMPLES;
    bit value;
    noise.source[s].valid_pct = 100;
    while (noise.source[s].samples < start + CM_WINDOW_SAMPLES - CM_HEALTH_RCT_CUTOFF)
      @(negedge clk);
    check(noise.source[s].samples == start + CM_WINDOW_SAMPLES - CM_HEALTH_RCT_CUTOFF,
          "window for the last-sample failure already started");
    value = !noise.source[s].window[CM_WINDOW_SAMPLES-1-(CM_WINDOW_SAMPLES-CM_HEALTH_RCT_CUTOFF-1)];
    noise.source[s].stuck = value;
    while (noise.source[s].samples < start + CM_WINDOW_SAMPLES) @(negedge clk);
    noise.source[s].stuck = !value;
    while (noise.source[s].samples < start + CM_WINDOW_SAMPLES + 1) @(negedge clk);
    noise.source[s].stuck = -1;
    expect_line($sformatf("LASTFAIL %0d %0d %0d", noise.epoch, s, index));
    $display("source %0d: run of %0d ends on the last sample of window %0d at cycle %0d", s,
             CM_HEALTH_RCT_CUTOFF, index, vif.cycle);
  endtask

  task automatic wait_window_start(int s);
    @(negedge clk);
    while (noise.source[s].samples % CM_WINDOW_SAMPLES != 0) @(negedge clk);
  endtask

  `include "named_tests.svh"

  // MAIN
  initial begin
    vif.rst_n = 1'b0;
    vif.flr_req = '0;
    vif.bus_master_en = '1;
    vif.msix_en = '0;
    vif.msix_fmask = '0;
    vif.ats_en = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dr14_ded";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    noise = new(vif, "windows.log");
    expect_fd = $fopen("named_expect.txt", "w");
    for (int f = 0; f < CM_NFUNC; f++) guest[f] = new(ctrl, f);
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "dr14_ded": test_dr14_ded();
      "dr13_errq": test_dr13_errq();
      "flr": test_flr();
      "flr_pf": test_flr_pf();
      "dr12_poll": test_dr12_poll();
      "dr3_last_sample": test_dr3_last_sample();
      "health": test_health();
      "zeroize": test_zeroize();
      "recover_reset": test_recover_reset();
      "prefix_held": test_prefix_held();
      "split_write": test_split_write();
      "zeroize_take": test_zeroize_take();
      "kat_drain": test_kat_drain();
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
    $display(
        "summary: test %s, %0d cycles, %0d windows logged, %0d error records, %0d checks failed",
        test_name, vif.cycle, noise.windows_logged, err_log.size(), test_errors);
    ctrl.summary();
    if (ctrl.errors + test_errors > 0)
      $fatal(1, "test %s failed: %0d mismatches", test_name, ctrl.errors + test_errors);
    $display("test %s passed", test_name);
    $finish;
  end
endmodule
