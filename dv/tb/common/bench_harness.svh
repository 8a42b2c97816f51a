// MODELS AND RUN STATE
cm_ref_model ref_model;
cm_ctrl_model ctrl;
cm_noise_model noise;
cm_host_mem host;
cm_xlat_agent agent;  // null when the bench has no translation agent
cm_guest guest[CM_NFUNC];
cm_ring_guest ring[CM_NFUNC];
string test_name;
longint max_cycles;
int test_errors;
bit traffic_on;
bit flr_expected[CM_NFUNC];
bit own_err_loop;  // the bench takes error records itself
bit credits_at_boot;  // boot draws the credit limits
bit credits_drawn;
bit own_source_reads;  // the tests judge SRC_STATE themselves
bit plain_flr;  // no fences or pool cuts around an FLR
bit unfenced_flr;  // pools cut and checked, but requests may meet the FLR
bit exact_ring_stats;  // shutdowns, discards and words checked too
int expect_fd;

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
`include "paths.svh"

// Models, guests and ring drivers, with the translation agent on request
task automatic build_env(bit with_agent, string expect_name);
  vif.flr_req = '0;
  vif.bus_master_en = '1;
  vif.msix_en = '0;
  vif.msix_fmask = '0;
  vif.ats_en = '0;
  ref_model = new();
  ctrl = new(vif, ref_model, "entropy.log");
  host = ctrl.host_mem;
  if (with_agent) begin
    agent = new(vif, ref_model, host);
    ctrl.host_agent = agent;
  end
  noise = new(vif, "windows.log");
  expect_fd = $fopen(expect_name, "w");
  for (int f = 0; f < CM_NFUNC; f++) begin
    guest[f] = new(ctrl, f);
    if (f > 0) ring[f] = new(guest[f], host);
  end
  set_sideband(1, CM_NVF, 16'h0100, 16'h0001, 16'h0001);
endtask

task automatic start_env();
  ctrl.silent_sources = noise.silent_mask();
  ctrl.drive_reset_values();
  fork
    ctrl.rx_loop();
    ctrl.rx_watch();
    ctrl.tx_loop();
    ctrl.credit_loop();
    noise.run();
  join_none
  if (!own_err_loop) begin
    fork
      ctrl.err_loop();
    join_none
  end
  if (agent != null) begin
    fork
      agent.run();
    join_none
  end
endtask

task automatic apply_reset(int cycles);
  vif.rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  vif.rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic boot(bit [15:0] pf);
  if (credits_at_boot) random_backpressure();
  set_sideband(1, CM_NVF, pf, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  repeat (40) @(posedge clk);
endtask

// Posted and completion credits both limited, returned after random delays.
// The design takes the limits at reset, so a second call keeps those drawn.
task automatic random_backpressure();
  if (credits_drawn) return;
  credits_drawn = 1;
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

task automatic ring_credits();
  random_backpressure();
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

// Posted credits come back no earlier than a given cycle, so posted TLPs
// queue inside the block while completions still flow. A bench that holds
// them its own way defines CM_BENCH_OWN_POSTED_HOLD.
`ifndef CM_BENCH_OWN_POSTED_HOLD
bit posted_hold;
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
`endif

// EXPECTATION FILE
task automatic expect_line(string line);
  $fdisplay(expect_fd, "%s", line);
endtask

// Zeroize and FLR empty pools, so the entropy check lets a digest end early there
task automatic cut_pools(int first, int last);
  for (int f = first; f <= last; f++)
    expect_line($sformatf("CUT %0d %0d %0d", ctrl.epoch, f, vif.cycle));
endtask

// REGISTER ACCESS
// The shared models judge the value, and the caller also gets it
task automatic read_reg(int f, bit [15:0] off, output bit [31:0] value);
  cm_req r;
  guest[f].reg_read(off, 1, r);
  wait_done(r, 4000);
  value = r.first_dw;
endtask

// The caller judges this read itself and the shared models only its header,
// and with host_checks also a counter of host traffic
task automatic take_over(cm_req r, bit host_checks = 0);
  bit [25:0] k;
  while (r.arrival == 0 && !r.dropped) @(negedge clk);
  k = ctrl.key(r.rid, r.tag);
  if (ctrl.outstanding.exists(k) && ctrl.outstanding[k].req == r) begin
    cm_expect e = ctrl.outstanding[k];
    e.window   = 0;
    e.reg_mask = '{0, 0};
    e.reg_max  = '{-1, -1};
    if (!host_checks) e.host_read = '{0, 0};
  end
endtask

task automatic read_own(int f, bit [15:0] off, output bit [31:0] value, input bit host_checks = 0);
  cm_req r;
  guest[f].reg_read(off, 1, r);
  take_over(r, host_checks);
  wait_done(r, 4000);
  value = r.first_dw;
endtask

task automatic settle_writes();
  while (ctrl.p_queue.size() > 0) @(posedge clk);
  repeat (4) @(posedge clk);
endtask

// The controller model picks posted or non-posted at random, so a write
// that a later read depends on is sent alone
task automatic write_reg(int f, bit [15:0] off, bit [31:0] data);
  guest[f].reg_write(off, data);
  settle_writes();
endtask

task automatic set_weight(int f, int weight, int blocks = CM_CAP_DEF);
  write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'(blocks) << CM_POOL_CFG_CAP_LO) | 32'(weight));
endtask

// A value below the minimum stores the minimum
task automatic set_timeout(int cycles);
  write_reg(0, CM_ATC_TIMEOUT, 32'(cycles));
  if (agent != null) agent.timeout = cycles < CM_ATC_TIMEOUT_MIN ? CM_ATC_TIMEOUT_MIN : cycles;
endtask

// SOURCES
function automatic int src_state(bit [31:0] states, int s);
  return states[2*s+:2];
endfunction

task automatic read_states(output bit [31:0] states);
  if (own_source_reads) read_own(0, CM_SRC_STATE, states);
  else read_reg(0, CM_SRC_STATE, states);
endtask

// Called with one argument, that is the timeout and every source must be healthy
task automatic wait_healthy(int mask_or_timeout, int timeout = -1);
  bit [3:0] mask = timeout < 0 ? 4'hF : mask_or_timeout[3:0];
  int limit = timeout < 0 ? mask_or_timeout : timeout;
  bit [31:0] states;
  longint start = vif.cycle;
  bit healthy = 0;
  while (!healthy && vif.cycle < start + limit) begin
    read_states(states);
    healthy = 1;
    for (int s = 0; s < CM_NSRC; s++)
    if (mask[s] && src_state(states, s) != CM_SRC_HEALTHY) healthy = 0;
    if (!healthy) repeat (100) @(posedge clk);
  end
  check(healthy, $sformatf(
        "sources %b not healthy after %0d cycles (SRC_STATE %h)", mask, limit, states));
endtask

task automatic set_sources(bit [3:0] mask, int valid_pct);
  for (int s = 0; s < CM_NSRC; s++) if (mask[s]) noise.source[s].valid_pct = valid_pct;
endtask

task automatic wait_state(int s, int state, int timeout);
  bit [31:0] states;
  longint start = vif.cycle;
  read_states(states);
  while (src_state(
      states, s
  ) != state && vif.cycle < start + timeout) begin
    repeat (50) @(posedge clk);
    read_states(states);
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

// POOL CONTENTS
function automatic int pool_addr(int f, int word);
  return (f % CM_BANK_FUNCS) * CM_POOL_WORDS + word;
endfunction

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

task automatic wait_level(int f, int words, int timeout);
  bit [31:0] value = 0;
  longint start = vif.cycle;
  while (value < words && vif.cycle < start + timeout) begin
    read_reg(f, CM_FN_LEVEL, value);
    repeat (200) @(posedge clk);
  end
  check(value >= words, $sformatf("function %0d level %0d, %0d expected", f, value, words));
endtask

// A zeroized pool holds zero words, whose SECDED check bits are zero too
function automatic int pool_nonzero(int f);
  int count = 0;
  for (int w = 0; w < CM_POOL_WORDS; w++)
  if (pool_peek(f / CM_BANK_FUNCS, pool_addr(f, w)) !== '0) count++;
  return count;
endfunction

// FENCES
// The reference model takes the FLR state of a request at its arrival, and
// the design sees flr_req a cycle or more after the model is told. Requests
// of the function are therefore kept off RX around both edges of an FLR.
// Bench loops test guard and count themselves in sending around each guest
// call.
bit guard  [CM_NFUNC];
int sending[CM_NFUNC];

function automatic bit queued_for(int f);
  foreach (ctrl.np_queue[i]) if (ctrl.np_queue[i].func == f) return 1;
  foreach (ctrl.p_queue[i]) if (ctrl.p_queue[i].func == f) return 1;
  return 0;
endfunction

// The last request taken from the queue may still be on RX for a few beats
task automatic fence(int f);
  guard[f] = 1;
  while (sending[f] > 0 || queued_for(f)) @(posedge clk);
  repeat (64) @(posedge clk);
endtask

// FLR
// The latency is inout so that a caller can leave it out, because Verilator
// refuses a default on an output
longint flr_latency;
longint flr_start_at[CM_NFUNC];
longint flr_done_at[CM_NFUNC];
cm_req flr_reads[$];  // reads that must be answered before flr_done
int open_at_done;  // of those, still unanswered when flr_done was seen
int dirty_at_req;  // nonzero words in the pool of the reset function at flr_req

// Pools are sampled in the cycle flr_done is seen, before any refill can land
task automatic flr(int f, inout longint latency = flr_latency);
  longint start;
  if (!plain_flr) begin
    if (!unfenced_flr) fence(f);
    if (f == 0) cut_pools(0, CM_NVF);
    else cut_pools(f, f);
    dirty_at_req = pool_nonzero(f);
  end
  ref_model.flr_begin(f);
  vif.flr_req[f] <= 1'b1;
  @(posedge clk);
  start = vif.cycle;
  flr_start_at[f] = start;
  while (!vif.flr_done[f] && vif.cycle < start + 20000) begin
    @(posedge clk);
    if (vif.cycle == start + 16) guard[f] = 0;
  end
  latency = vif.cycle - start;
  flr_done_at[f] = vif.cycle;
  check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
  check(latency <= 4000, $sformatf("flr_done[%0d] %0d cycles after flr_req", f, latency));
  open_at_done = 0;
  foreach (flr_reads[i]) if (!flr_reads[i].done) open_at_done++;
  if (!plain_flr) begin
    for (int g = f; g <= (f == 0 ? CM_NVF : f); g++) begin
      int dirty = pool_nonzero(g);
      check(dirty == 0, $sformatf(
            "pool of function %0d holds %0d nonzero words at flr_done[%0d]", g, dirty, f));
    end
    if (!unfenced_flr) fence(f);
  end
  flr_expected[f] = 1;
  vif.flr_req[f] <= 1'b0;
  repeat (2) @(posedge clk);
  check(!vif.flr_done[f], $sformatf("flr_done[%0d] still high a cycle after flr_req fell", f));
  flr_expected[f] = 0;
  ref_model.flr_end(f);
  if (plain_flr || unfenced_flr) return;
  repeat (16) @(posedge clk);
  guard[f] = 0;
endtask

// RINGS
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

// Cycles until the host log has been still for the given time
task automatic host_quiet(int still, int timeout, string what);
  longint start = vif.cycle;
  longint last_change = vif.cycle;
  longint seen = host.log.size();
  while (vif.cycle < last_change + still && vif.cycle < start + timeout) begin
    @(posedge clk);
    if (host.log.size() != seen) begin
      seen = host.log.size();
      last_change = vif.cycle;
    end
  end
  check(vif.cycle < start + timeout, $sformatf(
        "%s: posted writes still arriving %0d cycles on", what, timeout));
endtask

// The noise log holds aligned windows only. After a recover the design's
// windows are offset from them, so a source stopped inside an aligned window
// could still have completed a window whose tail was never logged. Each
// source is therefore stopped on a window boundary.
task automatic stop_sources();
  bit [3:0] running = 4'hF;
  while (running != 0) begin
    @(negedge clk);
    for (int s = 0; s < CM_NSRC; s++) begin
      if (running[s] && (noise.source[s].fill == 0 || noise.source[s].valid_pct == 0)) begin
        noise.source[s].valid_pct = 0;
        running[s] = 0;
      end
    end
  end
endtask

// READ LOOPS
// 16-DW reads back to back, up to the function's held-read limit outstanding
bit reading[CM_NFUNC];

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

// Sources go quiet, the rings drain and the last write-backs arrive
task automatic quiesce(int timeout);
  traffic_on = 0;
  foreach (reading[f]) reading[f] = 0;
  if (agent != null) agent.inval_gap = 0;
  foreach (ring[f]) if (ring[f] != null) ring[f].running = 0;
  stop_sources();
  host_quiet(3000, timeout, "quiesce");
  wait_idle(8000);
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

// Ring counters against the host's counts, with nothing in flight
task automatic ring_counters(int f);
  bit [31:0] value;
  bit [31:0] discards;
  bit [31:0] words;
  cm_ring_state st = host.ring[f];
  if (exact_ring_stats) foreach (ring_regs[i]) read_reg(f, ring_regs[i], value);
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
  if (!exact_ring_stats) return;

  read_reg(f, CM_RING_SHUTDOWNS, value);
  check(value == st.stat_shutdowns, $sformatf(
        "VF %0d RING_SHUTDOWNS %0d, host saw %0d", f, value, st.stat_shutdowns));
  read_reg(f, CM_RING_DISCARDS, discards);
  if (!st.discards_open)
    check(
        discards == st.ded_discards, $sformatf(
        "VF %0d RING_DISCARDS %0d, %0d double-error entries injected", f, discards, st.ded_discards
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

// END OF TEST
// The noise log holds whole windows only, so the run goes on until every
// window a delivered digest could come from is complete
task automatic finish_test();
  traffic_on = 0;
  wait_idle(8000);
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
endtask
