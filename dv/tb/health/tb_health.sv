`timescale 1ns / 1ps

`include "paths.svh"
`include "health_paths.svh"

// Named after the shared bench so that the fault-injection paths resolve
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

  // Translation completions and invalidate requests sent from the bench
  class hl_rx_agent extends cm_host_agent;
    cm_rx_beats queue[$];

    virtual function bit next_rx(output cm_req r);
      r = null;
      if (queue.size() == 0) return 0;
      r = queue.pop_front();
      return 1;
    endfunction
  endclass

  cm_ref_model   ref_model;
  cm_ctrl_model  ctrl;
  cm_noise_model noise;
  cm_host_mem    host;
  hl_rx_agent    rx_agent;
  cm_guest       guest          [CM_NFUNC];
  cm_ring_guest  ring           [CM_NFUNC];
  string         test_name;
  longint        max_cycles;
  int            test_errors;
  int            expect_fd;
  bit            err_hold;
  int            err_stall_pct;
  bit            traffic_on;
  int            internal_errors[int];  // func * 8 + type
  bit            flr_expected   [CM_NFUNC];

  err_record_t   err_log        [       $];
  cm_req         watched        [       $];  // completion cycle recorded
  longint        watched_done   [       $];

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
      vif.err_ready <= !err_hold && $urandom_range(99) >= err_stall_pct;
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

  function automatic int count_records(int func, int kind, bit overflow);
    int count = 0;
    foreach (err_log[i])
    if (err_log[i].func == func && err_log[i].kind == kind && err_log[i].overflow == overflow)
      count++;
    return count;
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

  task automatic boot(bit [15:0] pf);
    set_sideband(1, CM_NVF, pf, 16'h0001, 16'h0001);
    start_env();
    apply_reset(20);
    repeat (40) @(posedge clk);
  endtask

  // Posted and completion credits both limited, returned after random delays
  task automatic random_backpressure();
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

  // REGISTER ACCESS
  // Counters the models predict are checked by them as well
  task automatic read_reg(int f, bit [15:0] off, output bit [31:0] value);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    wait_done(r, 4000);
    value = r.first_dw;
  endtask

  task automatic peek_reg(int f, bit [15:0] off, output bit [31:0] value);
    cm_req r;
    guest[f].reg_read(off, 1, r);
    take_over(r);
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

  function automatic int src_state(bit [31:0] states, int s);
    return states[2*s+:2];
  endfunction

  task automatic wait_state(int s, int state, int timeout);
    bit [31:0] states;
    longint start = vif.cycle;
    peek_reg(0, CM_SRC_STATE, states);
    while (src_state(
        states, s
    ) != state && vif.cycle < start + timeout) begin
      repeat (50) @(posedge clk);
      peek_reg(0, CM_SRC_STATE, states);
    end
    check(src_state(states, s) == state, $sformatf(
          "source %0d in state %0d after %0d cycles, expected %0d (SRC_STATE %h)",
          s,
          src_state(
              states, s
          ),
          timeout,
          state,
          states
          ));
  endtask

  task automatic wait_healthy(bit [3:0] mask, int timeout);
    bit [31:0] states;
    longint start = vif.cycle;
    bit healthy = 0;
    while (!healthy && vif.cycle < start + timeout) begin
      peek_reg(0, CM_SRC_STATE, states);
      healthy = 1;
      for (int s = 0; s < CM_NSRC; s++)
      if (mask[s] && src_state(states, s) != CM_SRC_HEALTHY) healthy = 0;
      if (!healthy) repeat (100) @(posedge clk);
    end
    check(healthy, $sformatf(
          "sources %b not healthy after %0d cycles (SRC_STATE %h)", mask, timeout, states));
  endtask

  task automatic src_stat(int s, bit [15:0] which, output bit [31:0] value);
    peek_reg(0, CM_SRC_STATS + 16'(16 * s) + which, value);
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

  // MSI-X OF THE PF
  // The PF's table is written like a VF's, through a ring driver used for
  // nothing else
  task automatic pf_msix_on();
    ring[0].program_msix();
    guest[0].reg_write(CM_REGION_MSIX + CM_MSIX_CTRL, 32'h0);
    while (ctrl.p_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    vif.msix_en[0] = 1'b1;
  endtask

  function automatic int pf_messages(int v);
    return host.msix[0].messages[v];
  endfunction

  // TRAFFIC
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      window_read(f, $urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic start_ring(int f, int size_k, int threshold);
    vif.msix_en[f] = 1'b1;
    ring[f].program_msix();
    ring[f].setup(size_k, threshold);
    ring[f].enable();
    fork
      automatic int g = f;
      ring[g].run(64'h7FFF_FFFF_FFFF_FFFF);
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

  function automatic int pool_addr(int f, int word);
    return (f % CM_BANK_FUNCS) * CM_POOL_WORDS + word;
  endfunction

  task automatic wait_level(int f, int words, int timeout);
    bit [31:0] value = 0;
    longint start = vif.cycle;
    while (value < words && vif.cycle < start + timeout) begin
      read_reg(f, CM_FN_LEVEL, value);
      repeat (200) @(posedge clk);
    end
    check(value >= words, $sformatf("function %0d level %0d, %0d expected", f, value, words));
  endtask

  // SOURCE PATTERNS
  // Called on a falling edge with the source at 100% valid. The noise model
  // draws a sample at each rising edge, so its knobs are set on falling
  // edges. A sample drawn at one edge is on src_bit during the cycle that
  // follows, and that cycle is returned for pattern[mark].
  task automatic drive_samples(int s, bit pattern[$], int mark, output longint mark_cycle);
    foreach (pattern[i]) begin
      noise.source[s].stuck = pattern[i];
      @(negedge clk);
      if (i == mark) mark_cycle = vif.cycle;
    end
    noise.source[s].stuck = -1;
  endtask

  task automatic wait_window_start(int s);
    @(negedge clk);
    while (noise.source[s].samples % CM_WINDOW_SAMPLES != 0) @(negedge clk);
  endtask

  // KNOWN-ANSWER TEST
  // Kept static because the simulator refuses a force inside an automatic task
  task kat_break(bit on);
    if (on) force `CM_PATH_KAT_BREAK = 1'b1;
    else release `CM_PATH_KAT_BREAK;
  endtask

  // RX TLPS OF THE HOST
  function automatic cm_rx_beats xlat_completion(int f, bit [9:0] tag, bit poisoned,
                                                 bit bad_length);
    cm_rx_beats t = new();
    bit [127:0] header = '0;
    t.label = "translation completion";
    t.func = f;
    t.rid = ref_model.rid_of(f);
    header[31:0] = {
      CM_FMT_3DW_D, CM_TYPE_CPL, tag[9], 3'd0, tag[8], 4'd0, poisoned, 2'd0, 2'd0, 10'd2
    };
    header[63:32] = {16'h0000, CM_CPL_SC, 1'b0, 12'd8};
    header[95:64] = {t.rid, tag[7:0], 8'h00};
    t.beats.push_back(header);
    t.beats.push_back({64'd0, 32'h0000_1003, 32'h0000_0001});
    if (bad_length) t.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    return t;
  endfunction

  function automatic cm_rx_beats inval_request(int f, bit [4:0] itag, bit poisoned, bit bad_length);
    cm_rx_beats t = new();
    bit [127:0] header = '0;
    t.label = "invalidate request";
    t.func = f;
    t.rid = 16'h0008;
    header[31:0] = {
      CM_FMT_4DW_D, CM_TYPE_MSG_ID, 1'b0, 3'd0, 1'b0, 4'd0, poisoned, 2'd0, 2'd0, 10'd2
    };
    header[63:32] = {t.rid, 3'd0, itag, CM_MSG_INV_REQ};
    header[95:64] = {ref_model.rid_of(f), 16'h0000};
    t.beats.push_back(header);
    t.beats.push_back({64'd0, 32'h0000_0000, 32'h0040_0000});
    if (bad_length) t.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    return t;
  endfunction

  // Sends one bench TLP, and expects its error record when err_type is given
  task automatic send_rx(cm_rx_beats t, int err_type);
    if (err_type >= 0) begin
      cm_err_exp x = new();
      x.req = t;
      x.func = t.func;
      x.err_type = err_type;
      x.hdr = t.beats[0];
      ctrl.err_pending.push_back(x);
    end
    rx_agent.queue.push_back(t);
    while (t.arrival == 0) @(posedge clk);
  endtask

  `include "health_tests.svh"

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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hl_quarantine";
    ref_model = new();
    ctrl = new(vif, ref_model, "entropy.log");
    rx_agent = new();
    ctrl.host_agent = rx_agent;
    host = ctrl.host_mem;
    noise = new(vif, "windows.log");
    expect_fd = $fopen("health_expect.txt", "w");
    for (int f = 0; f < CM_NFUNC; f++) begin
      guest[f] = new(ctrl, f);
      ring[f]  = new(guest[f], host);
    end
    set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
    $display("test %s", test_name);

    case (test_name)
      "hl_quarantine": test_hl_quarantine();
      "hl_all_failed": test_hl_all_failed();
      "hl_kat": test_hl_kat();
      "hl_errors": test_hl_errors();
      "hl_stats": test_hl_stats();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    traffic_on = 0;
    foreach (ring[f]) ring[f].running = 0;
    wait_idle(8000);

    // The noise log holds whole windows only, so run on until every window a
    // delivered digest could come from is complete. After a PF recover the
    // design's windows no longer line up with the log's, so the sources run
    // again for this, with the rings off so that nothing new is delivered.
    for (int f = 1; f < CM_NFUNC; f++) if (host.ring[f].enable) guest[f].reg_write(CM_RING_CTRL, 0);
    wait_idle(8000);
    set_sources(SRC_ALL, 100);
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
