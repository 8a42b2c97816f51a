// RUN STATE
longint run_stop;
bit paused;  // traffic loops wait while set
int ring_vfs[$];
int reader_vfs[$];
int ring_k[CM_NFUNC];
bit ring_hold[CM_NFUNC];  // an FLR or the PF reset owns the ring
bit ring_busy[CM_NFUNC];  // the ring is being restarted after a shutdown
int reader_weight[CM_NFUNC];
int reader_limit[CM_NFUNC];
int timeout_cycles;
int inval_gap;
int source_pct[CM_NSRC];
longint atc_reqs_base;
longint atc_invals_base;

// CLASS COUNTS
typedef enum int {
  EV_VF_FLR,
  EV_READER_FLR,
  EV_ATS,
  EV_FAULT,
  EV_INVAL,
  EV_BOGUS,
  EV_MASTER,
  EV_HEALTH_SOFT,
  EV_HEALTH_HARD,
  EV_RECOVER,
  EV_ZERO_ONE,
  EV_ZERO_ALL,
  EV_DROUGHT,
  EV_BACKPRESSURE,
  EV_CONFIG,
  EV_POOL_ECC,
  EV_KAT,
  EV_ERRQ_FULL,
  EV_RING_DED,
  EV_KINDS
} event_e;

int event_count[EV_KINDS];
int bad_sent[BAD_ROWS];
int vf_flrs;
int pf_flrs;
int vf_enable_cycles;
int health_faults;
int recovers;
int zeroizes;
int ats_on_events;
int ats_off_events;
int forced_faults;
int explicit_invals;
int ring_restarts;
int posted_holds;
int reg_writes;
int readbacks;
int stats_compared;
int source_fails[CM_NSRC];  // faults seen to take a source out of HEALTHY
int mid_window_recovers;
int ded_held;  // double errors in the word a held read was about to take
int ded_stored;
int sec_words;
int ded_since_flr[CM_NFUNC];
int drops_logged[CM_NFUNC];
int pool_ded;  // since the last PF FLR, as POOL_DED and POOL_SEC count
int pool_sec;
int state_changes;
int kat_passes;
int kat_failures;
longint pf_vector0_seen;  // before the PF FLR cleared the host model's counts
longint pf_vector1_seen;
cm_ring_guest pf_msix;
longint flip_cycle;
int errq_fills;  // error queues filled with more errors waiting
int errq_vector1;  // PF vector 1 messages from errors that found the queue full
int errq_ovf_records;
int ring_deds;  // ring entries staged over a double error

// Error records on the port, kept only while a test section asks for them
typedef struct {
  int func;
  int kind;
  bit hdr_valid;
  bit overflow;
} errq_record_t;

errq_record_t errq_log[$];
bit errq_logging;

always @(posedge clk)
  if (errq_logging && vif.err_valid && vif.err_ready)
    errq_log.push_back('{vif.err_func, vif.err_type, vif.err_hdr_valid, vif.err_overflow});

// TRAFFIC LOOPS
task automatic wait_clear(int f);
  while ((paused || guard[f]) && traffic_on) @(posedge clk);
endtask

task automatic read_loop(int f, int min_len, int max_len, int max_gap);
  cm_req r;
  while (traffic_on) begin
    wait_clear(f);
    if (!traffic_on) break;
    sending[f]++;
    guest[f].window_read($urandom_range(max_len, min_len), r);
    sending[f]--;
    repeat ($urandom_range(max_gap)) @(posedge clk);
  end
endtask

bit [15:0] pf_regs[] = '{
    CM_GLB_ID,
    CM_GLB_ERR_SENT,
    CM_GLB_ERR_OVF,
    CM_SRC_CTRL,
    CM_SRC_STATE,
    CM_SRC_EVENT,
    CM_CND_CTRL,
    CM_CND_STATUS,
    CM_CND_DIGESTS,
    CM_CND_QDROPS,
    CM_POOL_ZERO,
    CM_POOL_SEC,
    CM_POOL_DED,
    CM_HRT_BUSY,
    CM_HRT_EXPIRED,
    CM_ATC_TIMEOUT,
    CM_ATC_REQS,
    CM_ATC_MISSES,
    CM_ATC_FAULTS,
    CM_ATC_INVALS,
    CM_ATC_UNEXP,
    CM_ATC_SWEEPS
};

// GLB_VF is left out because its reset bit is not modelled
function automatic bit [15:0] random_reg(int f);
  int pick = $urandom_range(11);
  if (pick < 3) return 16'(4 * $urandom_range(CM_FN_MSGS / 4));
  if (pick < 6 && f != 0) return ring_regs[$urandom_range($size(ring_regs)-1)];
  if (pick < 7) return CM_REGION_MSIX + 16'(4 * $urandom_range(7));
  if (pick < 8) return $urandom_range(1) ? CM_PBA_LO : CM_PBA_HI;
  if (f != 0) return 16'(4 * $urandom_range(CM_FN_MSGS / 4));
  if (pick < 9) return CM_SRC_STATS + 16'(4 * $urandom_range(4 * CM_NSRC - 1));
  if (pick < 10 && $urandom_range(1)) return CM_POOL_CFG + 16'(4 * $urandom_range(CM_NVF));
  if (pick < 10) return CM_HRT_CFG + 16'(4 * $urandom_range(CM_NVF));
  return pf_regs[$urandom_range($size(pf_regs)-1)];
endfunction

// Reads that the models judge as they complete
task automatic register_loop(int f, int max_gap);
  cm_req r;
  while (traffic_on) begin
    bit [15:0] off;
    wait_clear(f);
    if (!traffic_on) break;
    off = random_reg(f);
    sending[f]++;
    guest[f].reg_read(off, (off[2] || off >= CM_REGION_GLOBAL) ? 1 : $urandom_range(2, 1), r);
    sending[f]--;
    repeat ($urandom_range(max_gap)) @(posedge clk);
  end
endtask

// Every row of the error table in turn, from a random function
task automatic bad_loop(int min_gap, int max_gap);
  int row = $urandom_range(BAD_ROWS - 1);
  while (traffic_on) begin
    int f = 0;
    int pick = $urandom_range(2);
    repeat ($urandom_range(max_gap, min_gap)) @(posedge clk);
    if (pick == 1) f = reader_vfs[$urandom_range(reader_vfs.size()-1)];
    else if (pick == 2) f = ring_vfs[$urandom_range(ring_vfs.size()-1)];
    wait_clear(f);
    if (!traffic_on) break;
    sending[f]++;
    guest[f].bad_request(bad_row_e'(row));
    sending[f]--;
    bad_sent[row]++;
    row = (row + 1) % BAD_ROWS;
  end
endtask

// RINGS
task automatic start_ring(int f);
  vif.msix_en[f] = 1'b1;
  ring[f].program_msix();
  ring[f].setup(ring_k[f], $urandom_range(8, 1));
  ring[f].enable();
  fork
    automatic int g = f;
    ring[g].run(run_stop);
  join_none
endtask

// Software writes 0 and then 1 to restart a shut-down ring, once its driver
// loop has ended
task automatic restart_ring(int f);
  ring[f].running = 0;
  repeat (host.grace + ring[f].gap_max) @(posedge clk);
  ring[f].disable_ring();
  repeat (200) @(posedge clk);
  start_ring(f);
  ring_restarts++;
endtask

// A ring shut down by translation faults is enabled again once its status
// write-back has arrived
task automatic ring_life(int f);
  start_ring(f);
  while (vif.cycle < run_stop) begin
    @(posedge clk);
    if (ring_hold[f] || !host.ring[f].status_wb_seen) continue;
    ring_busy[f] = 1;
    restart_ring(f);
    ring_busy[f] = 0;
  end
endtask

task automatic hold_ring(int f);
  ring_hold[f] = 1;
  while (ring_busy[f]) @(posedge clk);
  ring[f].running = 0;
endtask

// The old driver loop must have ended before a new one starts
task automatic resume_ring(int f);
  repeat (ring[f].gap_max + 100) @(posedge clk);
  start_ring(f);
  ring_hold[f] = 0;
endtask

function automatic int pick_ring_vf();
  return ring_vfs[$urandom_range(ring_vfs.size()-1)];
endfunction

function automatic bit answer_forced(int f);
  foreach (agent.forced[i]) if (agent.forced[i].func == f) return 1;
  return 0;
endfunction

// The first ring VF with ATS in the given state, from a random start,
// passing over VFs still owed a forced answer if asked to
function automatic int ring_vf_with_ats(bit on, bit skip_forced = 0);
  int start = $urandom_range(ring_vfs.size() - 1);
  for (int i = 0; i < ring_vfs.size(); i++) begin
    int f = ring_vfs[(start+i)%ring_vfs.size()];
    if (vif.ats_en[f] == on && !ring_hold[f] && !(skip_forced && answer_forced(f))) return f;
  end
  return -1;
endfunction

// CONFIGURATION
task automatic reader_config(int f);
  set_weight(f, reader_weight[f]);
  write_reg(0, CM_HRT_CFG + 16'(4 * f), 32'(reader_limit[f]));
endtask

// Out-of-range values store the nearest limit, so both are written now and then
task automatic config_write();
  int f = $urandom_range(1) ? 0 : reader_vfs[$urandom_range(reader_vfs.size()-1)];
  bit [31:0] value;
  bit [31:0] expected;
  int weight = $urandom_range(4) == 0 ? 0 : $urandom_range(3, 1);
  int blocks = $urandom_range(4) == 0 ? 100 : $urandom_range(CM_CAP_MAX, CM_CAP_MIN);
  int limit = $urandom_range(4) == 0 ? 12 : $urandom_range(CM_HRT_LIMIT_MAX, CM_HRT_LIMIT_MIN);
  set_weight(f, weight, blocks);
  read_reg(0, CM_POOL_CFG + 16'(4 * f), value);
  expected = {
    17'd0,
    7'(blocks > CM_CAP_MAX ? CM_CAP_MAX : blocks),
    4'd0,
    4'(weight < CM_WEIGHT_MIN ? CM_WEIGHT_MIN : weight)
  };
  check(value == expected, $sformatf(
        "POOL_CFG(%0d) reads %h after a write of weight %0d cap %0d", f, value, weight, blocks));
  write_reg(0, CM_HRT_CFG + 16'(4 * f), 32'(limit));
  read_reg(0, CM_HRT_CFG + 16'(4 * f), value);
  check(value == (limit > CM_HRT_LIMIT_MAX ? CM_HRT_LIMIT_MAX : limit), $sformatf(
        "HRT_CFG(%0d) reads %h after a write of %0d", f, value, limit));
  reader_weight[f] = weight < CM_WEIGHT_MIN ? CM_WEIGHT_MIN : weight;
  reader_limit[f]  = limit > CM_HRT_LIMIT_MAX ? CM_HRT_LIMIT_MAX : limit;
  reg_writes += 2;
  readbacks += 2;
endtask

// Bits above the field are reserved, and a value below 1,024 stores 1,024
task automatic program_timeout();
  bit [31:0] value;
  int low = $urandom_range(CM_ATC_TIMEOUT_MIN - 1);
  set_timeout(low);
  read_reg(0, CM_ATC_TIMEOUT, value);
  check(value == CM_ATC_TIMEOUT_MIN, $sformatf(
        "ATC_TIMEOUT reads %0d after a write of %0d", value, low));
  write_reg(0, CM_ATC_TIMEOUT, {12'hA5C, 20'(timeout_cycles)});
  agent.timeout = timeout_cycles;
  read_reg(0, CM_ATC_TIMEOUT, value);
  check(value == timeout_cycles, $sformatf(
        "ATC_TIMEOUT reads %0d after a write of %0d with reserved bits set", value, timeout_cycles
        ));
  reg_writes += 2;
  readbacks += 2;
endtask

// SOURCES
bit [31:0] last_states;
cm_guest control;  // PF reads of its own, so that the PF's held reads never delay them

task automatic poll_state(int s, int state, int timeout, output bit reached);
  longint start = vif.cycle;
  reached = 0;
  while (!reached && vif.cycle < start + timeout) begin
    cm_req r;
    control.reg_read(CM_SRC_STATE, 1, r);
    wait_done(r, 4000);
    last_states = r.first_dw;
    reached = src_state(last_states, s) == state;
    if (!reached) repeat (50) @(posedge clk);
  end
endtask

// PF VECTOR 0
// Each source state change is told to the host model before the design can
// make it, and only once the message of the previous change has arrived, so
// that no two changes merge into one message. A requalification or startup
// takes 4,096 samples, which leaves ample time between the two.
task automatic wait_vector0(string what);
  longint start = vif.cycle;
  while (host.msix[0].messages[0] < host.msix[0].events[0] && vif.cycle < start + 3000)
    @(posedge clk);
  check(host.msix[0].messages[0] == host.msix[0].events[0], $sformatf(
        "%s: %0d PF vector 0 messages for %0d source state changes",
        what,
        host.msix[0].messages[0],
        host.msix[0].events[0]
        ));
endtask

task automatic expect_change(string what);
  wait_vector0(what);
  host.msix[0].events[0]++;
  host.msix[0].pending[0] = 1;
  state_changes++;
endtask

// The PF table is at its reset value after reset and after a PF FLR, and
// state changes before this are merged into one pending message
task automatic pf_msix_on(bit changes_pending);
  pf_msix.high = $urandom_range(1);
  pf_msix.program_msix();
  settle_writes();
  host.msix[0].events_open[0] = 0;
  if (changes_pending) begin
    host.msix[0].events[0]++;
    host.msix[0].pending[0] = 1;
  end
  vif.msix_en[0] = 1'b1;
  wait_vector0("PF MSI-X enabled");
endtask

// The recover lands inside a window, so the design's windows are offset from
// the logged ones until the end of the run
task automatic recover_source(int s);
  bit reached;
  int fill;
  do @(negedge clk); while (noise.source[s].fill < 64 || noise.source[s].fill > 960);
  fill = noise.source[s].fill;
  expect_change($sformatf("before the recover of source %0d", s));
  write_reg(0, CM_SRC_CTRL, 32'h1 << s);
  expect_change($sformatf("recover of source %0d", s));
  poll_state(s, CM_SRC_STARTUP, 2000, reached);
  check(reached, $sformatf(
        "source %0d not in STARTUP after its recover at window sample %0d (SRC_STATE %h)",
        s,
        fill,
        last_states
        ));
  if (noise.source[s].fill != fill) mid_window_recovers++;
  recovers++;
  reg_writes++;
endtask

// A short stuck run fails the repetition-count test once, so the source
// drops to DEGRADED and requalifies by itself
task automatic soft_fault();
  int s = $urandom_range(CM_NSRC - 1);
  bit reached;
  wait_healthy(4'h1 << s, 20000);
  expect_change($sformatf("before source %0d sticks briefly", s));
  @(negedge clk);
  noise.source[s].stuck = $urandom_range(1);
  repeat ($urandom_range(240, 160)) @(posedge clk);
  @(negedge clk);
  noise.source[s].stuck = -1;
  expect_change($sformatf("source %0d stuck briefly", s));
  poll_state(s, CM_SRC_DEGRADED, 3000, reached);
  check(reached, $sformatf(
        "source %0d never DEGRADED after a stuck run (SRC_STATE %h)", s, last_states));
  if (reached) begin
    health_faults++;
    source_fails[s]++;
  end
  $display("%s: source %0d stuck briefly at cycle %0d, DEGRADED %0d", test_name, s, vif.cycle,
           reached);
  wait_healthy(4'h1 << s, 20000);
  wait_vector0($sformatf("source %0d HEALTHY again", s));
endtask

// A stuck source fails again in DEGRADED and only a PF recover brings it back
task automatic hard_fault();
  int s = $urandom_range(CM_NSRC - 1);
  bit reached;
  expect_change($sformatf("before source %0d sticks", s));
  @(negedge clk);
  noise.source[s].stuck = $urandom_range(1);
  expect_change($sformatf("source %0d stuck", s));
  poll_state(s, CM_SRC_FAILED, 12000, reached);
  check(reached, $sformatf("source %0d never FAILED while stuck (SRC_STATE %h)", s, last_states));
  @(negedge clk);
  noise.source[s].stuck = -1;
  if (reached) begin
    health_faults++;
    source_fails[s]++;
  end
  repeat ($urandom_range(400, 50)) @(posedge clk);
  recover_source(s);
  $display("%s: source %0d FAILED %0d, recovered at cycle %0d", test_name, s, reached, vif.cycle);
  wait_healthy(4'h1 << s, 20000);
  wait_vector0($sformatf("source %0d HEALTHY after its recover", s));
endtask

task automatic recover_healthy();
  int s = $urandom_range(CM_NSRC - 1);
  recover_source(s);
  $display("%s: healthy source %0d recovered at cycle %0d", test_name, s, vif.cycle);
  wait_healthy(4'h1 << s, 20000);
  wait_vector0($sformatf("source %0d HEALTHY after its recover", s));
endtask

// Held reads pile up past the tracker while the pools are dry
task automatic drought();
  int length = $urandom_range(6000, 2500);
  set_sources(4'hF, 0);
  repeat (length) @(posedge clk);
  for (int s = 0; s < CM_NSRC; s++) noise.source[s].valid_pct = source_pct[s];
  $display("%s: sources paused for %0d cycles", test_name, length);
endtask

// ZEROIZE
task automatic zeroize(bit all);
  int f = 0;
  int pick = $urandom_range(5);
  bit [31:0] value;
  longint start;
  if (all) pick = 0;
  if (pick == 1 || pick == 2) f = pick_ring_vf();
  else if (pick > 2) f = reader_vfs[$urandom_range(reader_vfs.size()-1)];
  if (all) cut_pools(0, CM_NVF);
  else cut_pools(f, f);
  write_reg(0, CM_POOL_ZERO,
            (32'h1 << CM_POOL_ZERO_GO) | (all ? 32'h1 << CM_POOL_ZERO_ALL : 32'(f)));
  start = vif.cycle;
  do begin
    read_reg(0, CM_POOL_ZERO, value);
  end while (value[CM_POOL_ZERO_BUSY] && vif.cycle < start + 20000);
  check(!value[CM_POOL_ZERO_BUSY], "POOL_ZERO still busy 20,000 cycles after the go");
  zeroizes++;
  reg_writes++;
  if (all) $display("%s: zeroize of every pool took %0d cycles", test_name, vif.cycle - start);
  else $display("%s: zeroize of function %0d took %0d cycles", test_name, f, vif.cycle - start);
endtask

// POOL ECC
task automatic zeroize_pool(int f);
  bit [31:0] value;
  longint start;
  cut_pools(f, f);
  write_reg(0, CM_POOL_ZERO, (32'h1 << CM_POOL_ZERO_GO) | 32'(f));
  start = vif.cycle;
  do begin
    read_reg(0, CM_POOL_ZERO, value);
  end while (value[CM_POOL_ZERO_BUSY] && vif.cycle < start + 20000);
  check(!value[CM_POOL_ZERO_BUSY], "POOL_ZERO still busy 20,000 cycles after the go");
  zeroizes++;
  reg_writes++;
endtask

// The entropy check numbers the words a function received in window
// completions since reset, and the dropped words among them
function automatic longint delivered_words(int f);
  longint words = drops_logged[f];
  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen && e.req.func == f && e.req.epoch == ctrl.epoch) words += e.bytes / 4;
  end
  return words;
endfunction

function automatic bit [CM_ECC_W-1:0] error_mask(int bits);
  bit [CM_ECC_W-1:0] mask = 0;
  while ($countones(mask) < bits) mask[$urandom_range(CM_ECC_W-1)] = 1'b1;
  return mask;
endfunction

function automatic bit is_ring_vf(int f);
  foreach (ring_vfs[i]) if (ring_vfs[i] == f) return 1;
  return 0;
endfunction

// Only the PF, the reading VFs and the ring VFs are ever active, and the
// rings keep the default weight
function automatic int draw_weight(int f);
  if (is_ring_vf(f)) return CM_WEIGHT_DEF;
  if (f == 0) return reader_weight[0];
  foreach (reader_vfs[i]) if (reader_vfs[i] == f) return reader_weight[f];
  return 0;
endfunction

// Cycles within which function f, made eligible with no deficit at the given
// weight, must get its first digest. It needs a few quantum steps to cover a
// block. Until then every other function spends at most the deficit it may
// hold (below one grant plus one quantum) and what it earns in those steps,
// and one digest may already be picked. Digests come at the rate of the
// sources' windows, with one window more per source for those under way and
// one window of the slowest source for hashing and the pool write.
function automatic longint refill_window(int f, int weight);
  int quantum = CM_QUANTUM_UNIT * weight;
  int steps = (CM_BLOCK_BYTES + quantum - 1) / quantum;
  int digests = 2 + CM_NSRC;
  real rate = 0.0;
  int slowest = 100;
  for (int g = 0; g < CM_NFUNC; g++) begin
    int grant = is_ring_vf(g) ? 2 * CM_BLOCK_BYTES : CM_BLOCK_BYTES;
    int earned = CM_QUANTUM_UNIT * draw_weight(g) * (steps + 1);
    if (g == f || draw_weight(g) == 0) continue;
    digests += (grant + earned - 1) / CM_BLOCK_BYTES;
  end
  for (int s = 0; s < CM_NSRC; s++) begin
    rate += source_pct[s] / (100.0 * CM_WINDOW_SAMPLES);
    if (source_pct[s] < slowest) slowest = source_pct[s];
  end
  return longint'(digests / rate) + 100 * CM_WINDOW_SAMPLES / slowest;
endfunction

// Polled on both clock edges, because the design may fetch the word in the
// cycle after the refill commits. A constant bank index is needed for the
// path, hence the polling rather than a wait on the word.
task automatic flip_on_refill(int f, int trigger_word, int word, bit [CM_ECC_W-1:0] mask,
                              longint window);
  int bank = f / CM_BANK_FUNCS;
  bit [CM_ECC_W-1:0] old_word = pool_peek(bank, pool_addr(f, trigger_word));
  for (longint i = 0; i < 2 * window; i++) begin
    @(clk);
    if (pool_peek(bank, pool_addr(f, trigger_word)) !== old_word) begin
      pool_flip(bank, pool_addr(f, word), mask);
      flip_cycle = vif.cycle;
      return;
    end
  end
  flip_cycle = -1;
  $display("%s: no refill of VF %0d in %0d cycles", test_name, f, window);
endtask

task automatic own_read(int f, int len, output cm_req r);
  guest[f].window_read(len, r);
  wait_done(r, 4000);
endtask

function automatic int header_words(cm_req r);
  return r.header_dw[7:0] / 4;
endfunction

// One reading VF is taken out of the traffic and its pool zeroized, which
// puts the read pointer at word 0. A held read then waits for the first
// refill, and word 5 of it gets a double error as the refill commits. Later a
// stored word gets a double error and another a single-bit error. The weight
// is raised for the while, so that the refill comes before the deadline.
task automatic pool_ecc();
  int f = reader_vfs[$urandom_range(reader_vfs.size()-1)];
  bit [CM_ECC_W-1:0] ded_mask = error_mask(2);
  bit [CM_ECC_W-1:0] sec_mask = error_mask(1);
  longint base;
  longint pointer;
  bit [31:0] level = 0;
  int attempts = 0;
  int words;
  cm_req r;
  guard[f] = 1;
  while (sending[f] > 0 || queued_for(f) || ctrl.inflight(guest[f].rid) > 0) @(posedge clk);
  repeat (600) @(posedge clk);
  zeroize_pool(f);
  set_weight(f, CM_WEIGHT_MAX);
  reg_writes++;
  ctrl.ded_possible = 1;

  // Held read over the double error
  ctrl.expect_internal(f, CM_ERR_CORR_INT, 1);
  ref_model.ded_expected[f]++;
  base = delivered_words(f);
  flip_cycle = 0;
  fork
    flip_on_refill(f, 7, 5, ded_mask, refill_window(f, CM_WEIGHT_MAX));
  join_none
  repeat (2) @(posedge clk);

  // A read that finds the tracker full or expires empty is followed by
  // another. Other functions' held reads can fill the tracker for a while
  // when the sources are short, so a busy read waits before the next.
  do begin
    own_read(f, 16, r);
    attempts++;
    words = header_words(r);
    if (words == 0 && r.header_dw[CM_EH_BUSY]) repeat (200) @(posedge clk);
  end while (words == 0 && flip_cycle >= 0 && attempts < 40);
  wait (flip_cycle != 0);
  check(flip_cycle > 0, $sformatf("no refill of VF %0d after its zeroize", f));
  check(header_words(r) > 0, $sformatf("VF %0d: %0d reads without a word", f, attempts));

  // The word is in the pool once flipped, whichever read takes it
  if (flip_cycle > 0) begin
    expect_line($sformatf("DROP %0d %0d %0d", ctrl.epoch, f, base + 5));
    drops_logged[f]++;
    pool_ded++;
    ded_since_flr[f]++;
  end
  if (flip_cycle > 0 && header_words(r) > 0) begin
    pointer = header_words(r) + 1;
    if (r.arrival < flip_cycle) begin
      check(header_words(r) == 7, $sformatf(
            "VF %0d held read over a double error: header %h, expected 7 words", f, r.header_dw));
      ded_held++;
    end else begin
      check(header_words(r) >= 7 && header_words(r) <= 14, $sformatf(
            "VF %0d read over a stored double error: header %h", f, r.header_dw));
      ded_stored++;
    end
  end
  $display("%s: VF %0d word %0d double error flipped at cycle %0d, read header %h", test_name, f,
           base + 5, flip_cycle, r.header_dw);

  // Stored words: one corrected, one dropped. Short reads keep the pool
  // refilling and may take a word each.
  level = 0;
  for (int i = 0; i < 40 && level < 6; i++) begin
    own_read(f, 2, r);
    pointer += header_words(r);
    read_reg(f, CM_FN_LEVEL, level);
    if (level < 6) repeat (300) @(posedge clk);
  end
  check(level >= 6, $sformatf("VF %0d level %0d after 40 reads", f, level));
  if (level >= 6) begin
    ctrl.expect_internal(f, CM_ERR_CORR_INT, 1);
    ref_model.ded_expected[f]++;
    base = delivered_words(f);
    pool_flip(f / CM_BANK_FUNCS, pool_addr(f, (pointer + 1) % CM_POOL_WORDS), sec_mask);
    pool_flip(f / CM_BANK_FUNCS, pool_addr(f, (pointer + 3) % CM_POOL_WORDS), ded_mask);
    own_read(f, 16, r);
    expect_line($sformatf("DROP %0d %0d %0d", ctrl.epoch, f, base + 3));
    drops_logged[f]++;
    check(header_words(r) >= 5 && header_words(r) <= 14, $sformatf(
          "VF %0d read over a single and a double error at level %0d: header %h",
          f,
          level,
          r.header_dw
          ));
    ded_stored++;
    sec_words++;
    pool_ded++;
    pool_sec++;
    ded_since_flr[f]++;
    $display("%s: VF %0d words %0d and %0d flipped at level %0d, read header %h", test_name, f,
             base + 1, base + 3, level, r.header_dw);
  end
  ctrl.ded_possible = 0;
  set_weight(f, reader_weight[f]);
  reg_writes++;
  guard[f] = 0;
endtask

// RING ENTRY DOUBLE ERROR
// A ring VF's pool is zeroized with bus mastering off, so that the ring's
// next grant is words 0 to 15. One of them gets a double error once the pool
// holds all 16, and bus mastering returns. A VF with ATS off is preferred,
// because a translation fault can shut the ring down and add discards. A VF
// owed a forced answer is passed over, because that answer is a fault and
// often the second in a row.
task automatic ring_entry_ded();
  int f = ring_vf_with_ats(0, 1);
  int word = $urandom_range(15);
  int key;
  bit exact = f >= 0;
  bit [31:0] discards_before;
  bit [31:0] discards_after;
  bit [31:0] fn_ded_before;
  bit [31:0] fn_ded_after;
  bit [31:0] pool_ded_before;
  bit [31:0] pool_ded_after;
  longint entries_before;
  longint start;
  int seen_before;
  if (f < 0) f = ring_vf_with_ats(1, 1);
  if (f < 0) return;
  ring_hold[f] = 1;
  while (ring_busy[f]) @(posedge clk);
  if (!host.ring[f].running || host.ring[f].cause != CM_CAUSE_NONE) begin
    ring_hold[f] = 0;
    return;
  end

  // Reads of the VF would take the words ahead of the ring
  guard[f] = 1;
  while (sending[f] > 0 || queued_for(f) || ctrl.inflight(guest[f].rid) > 0) @(posedge clk);
  vif.bus_master_en[f] = 1'b0;
  repeat (600) @(posedge clk);
  read_own(f, CM_RING_DISCARDS, discards_before);
  read_own(f, CM_FN_DED, fn_ded_before);
  read_own(0, CM_POOL_DED, pool_ded_before);
  zeroize_pool(f);
  key = f * 8 + CM_ERR_CORR_INT;
  seen_before = ctrl.internal_seen.exists(key) ? ctrl.internal_seen[key] : 0;
  ctrl.expect_internal(f, CM_ERR_CORR_INT, 1);
  ref_model.ded_expected[f]++;
  wait_level(f, 16, 40000);

  pool_flip(f / CM_BANK_FUNCS, pool_addr(f, word), error_mask(2));
  host.ded_discard(f);
  pool_ded++;
  ded_since_flr[f]++;
  entries_before = host.ring[f].entries;
  vif.bus_master_en[f] = 1'b1;

  // The discarded entry is followed by a fresh grant. A random translation
  // fault may still shut the ring down, and the restart counts its entries
  // from 0.
  start = vif.cycle;
  while (host.ring[f].entries < entries_before + 1 && vif.cycle < start + 30000) begin
    @(posedge clk);
    if (!host.ring[f].status_wb_seen) continue;
    $display("%s: VF %0d ring shut down with cause %0d while held, restarted", test_name, f,
             host.ring[f].cause);
    restart_ring(f);
    entries_before = 0;
    start = vif.cycle;
  end
  check(host.ring[f].entries > entries_before, $sformatf(
        "VF %0d: no ring entry in %0d cycles after a double error in word %0d", f,
        vif.cycle - start, word));
  repeat (200) @(posedge clk);
  guard[f] = 0;
  read_own(f, CM_RING_DISCARDS, discards_after);
  read_own(f, CM_FN_DED, fn_ded_after);
  read_own(0, CM_POOL_DED, pool_ded_after);
  if (exact)
    check(discards_after == discards_before + 1, $sformatf(
          "VF %0d RING_DISCARDS %0d to %0d over one double-error entry", f, discards_before,
          discards_after));
  else
    check(discards_after > discards_before, $sformatf(
          "VF %0d RING_DISCARDS stayed at %0d over a double-error entry", f, discards_after));
  check(fn_ded_after == fn_ded_before + 1, $sformatf(
        "VF %0d FN_DED %0d to %0d over one double-error entry", f, fn_ded_before, fn_ded_after));
  check(pool_ded_after == pool_ded_before + 1, $sformatf(
        "POOL_DED %0d to %0d over one double-error entry of VF %0d", pool_ded_before,
        pool_ded_after, f));
  check((ctrl.internal_seen.exists(key) && ctrl.internal_seen[key] == seen_before + 1) ||
            ctrl.internal_overflowed.exists(key), $sformatf(
        "VF %0d: no corrected internal error record for a double-error entry", f));
  stats_compared += 3;
  ring_deds++;
  ring_hold[f] = 0;
  $display("%s: VF %0d ring entry over a double error in word %0d, RING_DISCARDS %0d to %0d (%s)",
           test_name, f, word, discards_before, discards_after, exact ? "ATS off" : "ATS on");
endtask

// ERROR QUEUE OVERFLOW
// Records are held off the port while four errors fill the queue and a few
// more find it full. No late translation answer is left to add a record of
// its own, and the traffic loops pause. Each error that finds the queue full
// is sent alone and must raise PF vector 1 before the next goes.
bad_row_e errq_rows[] = '{
    BAD_4K_CROSS, BAD_POISONED, BAD_TYPE, BAD_UNMAPPED, BAD_ACCESS_RULE, BAD_NO_FUNCTION
};

function automatic bit late_answer_open();
  foreach (agent.pending[i]) if (agent.pending[i].answer == XLAT_LATE) return 1;
  return 0;
endfunction

function automatic int errq_func();
  int pick = $urandom_range(2);
  if (pick == 1) return reader_vfs[$urandom_range(reader_vfs.size()-1)];
  if (pick == 2) return ring_vfs[$urandom_range(ring_vfs.size()-1)];
  return 0;
endfunction

// The model's error for a bad request, once the controller has sent it
task automatic send_error(int f, bad_row_e row, output cm_err_exp x);
  int queued_before = ctrl.err_pending.size();
  longint start = vif.cycle;
  guest[f].bad_request(row);
  while (ctrl.err_pending.size() == queued_before && vif.cycle < start + 4000) @(posedge clk);
  x = ctrl.err_pending.size() > queued_before ? ctrl.err_pending[queued_before] : null;
  check(x != null, $sformatf("function %0d request breaking %s was never sent", f, row.name()));
  bad_sent[row]++;
endtask

task automatic errq_full();
  int saved_ready = ctrl.err_ready_pct;
  int saved_late = agent.answer_pct[XLAT_LATE];
  int extra = $urandom_range(5, 2);
  int still = 0;
  int expected;
  int last_f;
  bad_row_e last_row;
  cm_err_exp queued[$];
  bit pending[int];  // function * 8 + type
  int keys[$];
  bit [31:0] sent_before;
  bit [31:0] sent_after;
  bit [31:0] ovf_before;
  bit [31:0] ovf_after;
  longint start;

  agent.answer_pct[XLAT_LATE] = 0;
  pause_traffic("error-queue overflow");
  start = vif.cycle;
  while (late_answer_open() && vif.cycle < start + 20000) @(posedge clk);
  check(!late_answer_open(), "late translation answers still due 20,000 cycles on");
  repeat (500) @(posedge clk);

  // Queue empty, with no pending bits
  ctrl.err_ready_pct = 100;
  start = vif.cycle;
  while (still < 64 && vif.cycle < start + 5000) begin
    @(posedge clk);
    still = vif.err_valid ? 0 : still + 1;
  end
  check(still >= 64, "error port still busy 5,000 cycles into the drain");
  read_own(0, CM_GLB_ERR_SENT, sent_before);
  read_own(0, CM_GLB_ERR_OVF, ovf_before);
  ctrl.err_ready_pct = 0;
  repeat (4) @(posedge clk);
  errq_log.delete();
  errq_logging = 1;

  // Four records fill the queue
  for (int i = 0; i < CM_ERRQ_DEPTH; i++) begin
    cm_err_exp x;
    send_error(errq_func(), errq_rows[$urandom_range(errq_rows.size()-1)], x);
    if (x != null) queued.push_back(x);
    repeat (60) @(posedge clk);
  end
  check(vif.err_valid, "no error record offered with four errors queued");

  // Later errors set pending bits, one of them twice now and then
  for (int i = 0; i < extra; i++) begin
    cm_err_exp x;
    longint vector1 = host.msix[0].messages[1];
    bit again = i > 0 && $urandom_range(2) == 0;
    int f = again ? last_f : errq_func();
    bad_row_e row = again ? last_row : errq_rows[$urandom_range(errq_rows.size()-1)];
    send_error(f, row, x);
    last_f = f;
    last_row = row;
    if (x == null) continue;
    pending[(x.func > CM_NVF ? 0 : x.func) * 8 + x.err_type] = 1;
    start = vif.cycle;
    while (host.msix[0].messages[1] == vector1 && vif.cycle < start + 3000) @(posedge clk);
    repeat (100) @(posedge clk);
    check(host.msix[0].messages[1] == vector1 + 1, $sformatf(
          "%0d PF vector 1 messages for function %0d %s with the error queue full",
          host.msix[0].messages[1] - vector1, x.func, row.name()));
    errq_vector1 += host.msix[0].messages[1] - vector1;
  end
  check(errq_log.size() == 0, $sformatf(
        "%0d error records taken while err_ready was low", errq_log.size()));

  // Release: the queued records, then one overflow record per pending bit
  foreach (pending[k]) keys.push_back(k);
  keys.sort();
  expected = queued.size() + keys.size();
  ctrl.err_ready_pct = 100;
  start = vif.cycle;
  while (errq_log.size() < expected && vif.cycle < start + 2000) @(posedge clk);
  repeat (200) @(posedge clk);
  errq_logging = 0;
  check(errq_log.size() == expected, $sformatf(
        "%0d error records after the release, expected %0d queued and %0d overflow",
        errq_log.size(), queued.size(), keys.size()));
  foreach (errq_log[i]) begin
    errq_record_t got = errq_log[i];
    bit overflow = i >= queued.size();
    int func;
    int kind;
    if (i >= expected) break;
    func = overflow ? keys[i-queued.size()] / 8 : queued[i].func;
    kind = overflow ? keys[i-queued.size()] % 8 : queued[i].err_type;
    check(got.func == func && got.kind == kind && got.overflow == overflow &&
              got.hdr_valid == !overflow, $sformatf(
          "error record %0d: function %0d type %0d header %0d overflow %0d, expected %0d %0d %0d %0d",
          i, got.func, got.kind, got.hdr_valid, got.overflow, func, kind, !overflow, overflow));
    if (got.overflow) errq_ovf_records++;
  end

  // Counters of the queue
  read_own(0, CM_GLB_ERR_SENT, sent_after);
  read_own(0, CM_GLB_ERR_OVF, ovf_after);
  check(sent_after - sent_before == expected, $sformatf(
        "GLB_ERR_SENT %0d to %0d over %0d records", sent_before, sent_after, expected));
  check(ovf_after - ovf_before == keys.size(), $sformatf(
        "GLB_ERR_OVF %0d to %0d over %0d overflow records", ovf_before, ovf_after, keys.size()));
  stats_compared += 4;
  errq_fills++;
  $display(
      "%s: error queue filled at cycle %0d, %0d more errors, %0d pending bits, %0d PF vector 1 messages",
      test_name, vif.cycle, extra, keys.size(), errq_vector1);

  ctrl.err_ready_pct = saved_ready;
  agent.answer_pct[XLAT_LATE] = saved_late;
  paused = 0;
endtask

// KNOWN-ANSWER TEST
// The delivering flag is clear while a test runs, so words already in the
// pools may be read without it. Forcing a bit of the round logic breaks the
// test, and the sources pause first so that no window is hashed while the bit
// is forced.
task automatic kat_rerun(bit [3:0] expected, string what);
  bit [31:0] value;
  longint start;
  write_reg(0, CM_CND_CTRL, 32'h1 << CM_CND_CTRL_KAT_RUN);
  start = vif.cycle;
  reg_writes++;
  do begin
    repeat (20) @(posedge clk);
    read_reg(0, CM_CND_STATUS, value);
  end while (value[CM_CND_ST_KAT_BUSY] && vif.cycle < start + 8000);
  check(value[3:0] == expected, $sformatf(
        "%s: CND_STATUS %h after %0d cycles, expected %h", what, value, vif.cycle - start, expected
        ));
  readbacks++;
  $display("%s: %s, CND_STATUS %h after %0d cycles", test_name, what, value, vif.cycle - start);
endtask

task automatic kat_events();
  longint vector1;
  longint start;
  ctrl.old_words_ok = 1;
  kat_rerun(4'b1010, "known-answer rerun");
  kat_passes++;

  set_sources(4'hF, 0);
  repeat (1500) @(posedge clk);
  ctrl.expect_internal(0, CM_ERR_UNCORR_INT, 1);
  vector1 = host.msix[0].messages[1];
  kat_break(1);
  kat_rerun(4'b0100, "known-answer rerun with a broken round");
  start = vif.cycle;
  while (host.msix[0].messages[1] == vector1 && vif.cycle < start + 1000) @(posedge clk);
  repeat (200) @(posedge clk);
  check(host.msix[0].messages[1] == vector1 + 1, $sformatf(
        "%0d PF vector 1 messages for one known-answer failure", host.msix[0].messages[1] - vector1
        ));
  pf_vector1_seen += host.msix[0].messages[1] - vector1;
  kat_failures++;
  kat_break(0);
  kat_rerun(4'b1010, "known-answer rerun repaired");
  kat_passes++;
  for (int s = 0; s < CM_NSRC; s++) noise.source[s].valid_pct = source_pct[s];
  repeat (2500) @(posedge clk);
  ctrl.old_words_ok = 0;
endtask

// FLR
// The design sees an FLR edge some cycles after the bench drives it, and
// judges a request some cycles after RX accepts it. Traffic of the function
// goes on through both edges, and the reference model takes either answer
// from a request that arrives within this many cycles of an edge.
localparam int FLR_EITHER_CYCLES = 16;

task automatic either_window(int f, bit on);
  ref_model.flr_either[f] = on;
  if (f == 0) for (int g = 1; g < CM_NFUNC; g++) ref_model.flr_either[g] = on;
endtask

// A few reads of the function straddle the edge
task automatic edge_traffic(int f);
  int count = $urandom_range(6, 3);
  repeat (count) begin
    cm_req r;
    if ($urandom_range(1)) guest[f].reg_read(CM_FN_ID, 1, r);
    else guest[f].window_read($urandom_range(CM_RD_MAX_DW, 1), r);
    repeat ($urandom_range(4)) @(posedge clk);
  end
endtask

task automatic open_flr(int f, output longint latency);
  longint start;
  if (f == 0) cut_pools(0, CM_NVF);
  else cut_pools(f, f);
  either_window(f, 1);
  if (f != 0) begin
    fork
      edge_traffic(f);
    join_none
  end
  repeat (FLR_EITHER_CYCLES) @(posedge clk);
  ref_model.flr_begin(f);
  vif.flr_req[f] <= 1'b1;
  @(posedge clk);
  start = vif.cycle;
  while (!vif.flr_done[f] && vif.cycle < start + 20000) begin
    @(posedge clk);
    if (vif.cycle == start + FLR_EITHER_CYCLES) either_window(f, 0);
  end
  either_window(f, 0);
  latency = vif.cycle - start;
  check(vif.flr_done[f], $sformatf("FLR of function %0d never finished", f));
  check(latency <= 4000, $sformatf("flr_done[%0d] %0d cycles after flr_req", f, latency));

  // flr_req is held a little past flr_done, which the handshake allows
  either_window(f, 1);
  if (f != 0) begin
    fork
      edge_traffic(f);
    join_none
  end
  repeat (FLR_EITHER_CYCLES) @(posedge clk);
  flr_expected[f] = 1;
  vif.flr_req[f] <= 1'b0;
  ref_model.flr_end(f);
  repeat (2) @(posedge clk);
  check(!vif.flr_done[f], $sformatf("flr_done[%0d] still high a cycle after flr_req fell", f));
  flr_expected[f] = 0;
  repeat (FLR_EITHER_CYCLES - 1) @(posedge clk);
  either_window(f, 0);
endtask

task automatic ring_vf_flr();
  int f = pick_ring_vf();
  longint latency;
  hold_ring(f);
  open_flr(f, latency);
  ded_since_flr[f] = 0;
  vf_flrs++;
  $display("%s: FLR of ring VF %0d took %0d cycles", test_name, f, latency);
  resume_ring(f);
endtask

task automatic reader_vf_flr();
  int f = reader_vfs[$urandom_range(reader_vfs.size()-1)];
  longint latency;
  open_flr(f, latency);
  ded_since_flr[f] = 0;
  vf_flrs++;
  $display("%s: FLR of reading VF %0d took %0d cycles", test_name, f, latency);
endtask

// A loop blocked on a tag slot may still send once the pause begins, so the
// pause lasts until the controller queues stay empty
task automatic pause_traffic(string what);
  int still = 0;
  longint start = vif.cycle;
  paused = 1;
  while (still < 64 && vif.cycle < start + 20000) begin
    @(posedge clk);
    still = ctrl.idle() ? still + 1 : 0;
  end
  check(still >= 64, $sformatf("%s: requests still in flight 20,000 cycles after the pause", what));
endtask

// The PF reset clears the global counters, so it runs with nothing in
// flight. VF Enable falls with it, as a controller clears it on a PF FLR,
// and is set again once the resets are done.
task automatic pf_flr();
  longint latency;
  bit [31:0] value;
  agent.inval_gap = 0;
  foreach (ring_vfs[i]) hold_ring(ring_vfs[i]);
  foreach (ring_vfs[i]) ring[ring_vfs[i]].disable_ring();
  pause_traffic("PF FLR");
  wait_invals(-1, 40000, "before the PF FLR");
  host_quiet(2000, 40000, "before the PF FLR");
  translation_quiet();
  repeat (500) @(posedge clk);

  agent.timeout = CM_ATC_TIMEOUT_DEF;
  vif.vf_enable <= 1'b0;
  wait_vector0("before the PF FLR");
  pf_vector0_seen = host.msix[0].messages[0];
  vif.msix_en[0]  = 1'b0;
  open_flr(0, latency);
  pf_flrs++;
  pool_ded = 0;
  pool_sec = 0;
  foreach (ded_since_flr[f]) ded_since_flr[f] = 0;
  ref_model.vf_enable = 0;
  read_reg(0, CM_GLB_VF, value);
  check(value == 32'(CM_NVF), $sformatf(
        "GLB_VF reads %h after the PF FLR with VF Enable clear", value));
  repeat ($urandom_range(400, 50)) @(posedge clk);
  vif.vf_enable <= 1'b1;
  ref_model.vf_enable = 1;
  repeat (60) @(posedge clk);
  vf_enable_cycles++;
  read_reg(0, CM_GLB_VF, value);
  check(value == (32'(CM_NVF) | 32'h1 << CM_GLB_VF_ENABLE), $sformatf(
        "GLB_VF reads %h after VF Enable was set again", value));
  read_reg(0, CM_ATC_TIMEOUT, value);
  check(value == CM_ATC_TIMEOUT_DEF, $sformatf("ATC_TIMEOUT reads %0d after the PF FLR", value));
  readbacks += 3;
  $display("%s: PF FLR took %0d cycles, VF Enable set again at cycle %0d", test_name, latency,
           vif.cycle);

  // Registers the reset returned to their defaults
  pf_msix_on(0);
  program_timeout();
  set_weight(0, reader_weight[0]);
  foreach (reader_vfs[i]) reader_config(reader_vfs[i]);
  atc_reqs_base   = agent.requests_seen;
  atc_invals_base = agent.inval_cpls;
  foreach (ring_vfs[i]) resume_ring(ring_vfs[i]);
  agent.inval_gap = inval_gap;
  paused = 0;
endtask

// TRANSLATION EVENTS
task automatic ats_set(int f, bit on);
  vif.ats_en[f] = on;
  if (on) ats_on_events++;
  else ats_off_events++;
  if (!on && $urandom_range(1)) agent.remap_silent(f, agent.ring_page(f, host.ring[f].entries));
  $display("%s: VF %0d ATS %s at cycle %0d", test_name, f, on ? "on" : "off", vif.cycle);
  repeat (agent.grace + 100) @(posedge clk);
endtask

// One ring VF loses ATS and one gains it, so that both edges are seen. A VF
// still owed a forced answer keeps ATS on, or the answer may never be given.
// Slow rings can owe their forced answers for most of the run, and when no
// VF with ATS on is free, the VF that gains ATS loses it again.
task automatic ats_toggle();
  int f = ring_vf_with_ats(1, 1);
  int g;
  if (f >= 0) ats_set(f, 0);
  repeat ($urandom_range(3000, 200)) @(posedge clk);
  g = ring_vf_with_ats(0);
  if (g >= 0) ats_set(g, 1);
  if (f >= 0 || g < 0) return;
  repeat ($urandom_range(3000, 200)) @(posedge clk);
  if (!ring_hold[g] && !answer_forced(g)) ats_set(g, 0);
endtask

xlat_answer_e fault_kinds[4] = '{XLAT_WCLEAR, XLAT_UR, XLAT_CA, XLAT_NONE};

// Each kind of fault once, on ring VFs with ATS on
task automatic translation_fault();
  foreach (fault_kinds[i]) begin
    int f = ring_vf_with_ats(1);
    if (f < 0) return;
    agent.force_answer(f, fault_kinds[i]);
    forced_faults++;
    $display("%s: a translation of VF %0d will be answered %s", test_name, f,
             fault_kinds[i].name());
  end
endtask

// A page at or just ahead of the producer, so that it is in use
task automatic explicit_invalidate();
  int f = ring_vf_with_ats(1);
  xlat_page_t page;
  int log2 = $urandom_range(5);
  bit remap = $urandom_range(1);
  bit pass = $urandom_range(1);
  if (f < 0) return;
  page = agent.ring_page(f, host.ring[f].entries + $urandom_range(CM_PAGE_ENTRIES));
  if (agent.invalidate(f, page, log2, remap, pass) != null) explicit_invals++;
endtask

task automatic master_toggle();
  int f = pick_ring_vf();
  if (ring_hold[f]) return;
  vif.bus_master_en[f] = 1'b0;
  $display("%s: VF %0d bus mastering off at cycle %0d", test_name, f, vif.cycle);
  repeat ($urandom_range(4000, 500)) @(posedge clk);
  vif.bus_master_en[f] = 1'b1;
endtask

// Credit returns stay inside the condition of the read bound, and posted
// credits are sometimes withheld for a while
task automatic backpressure();
  int pct = $urandom_range(100, 60);
  int hold = (posted_holds == 0 || $urandom_range(1)) ? $urandom_range(2500, 300) : 0;
  ctrl.tx_ready_pct = pct;
  ctrl.err_ready_pct = $urandom_range(100, 40);
  ctrl.return_min = $urandom_range(16, 1);
  ctrl.return_max = $urandom_range(ctrl.bound_return, ctrl.return_min);
  $display(
      "%s: tx_ready %0d%%, credits back after %0d to %0d cycles, posted held %0d cycles from cycle %0d",
      test_name, pct, ctrl.return_min, ctrl.return_max, hold, vif.cycle);
  if (hold == 0) return;
  hold_posted(vif.cycle + hold);
  repeat (hold) @(posedge clk);
  release_posted();
  posted_holds++;
endtask

// EVENTS
// Every kind runs once in random order before kinds are drawn at random.
// The PF reset runs once, near the middle of the run.
task automatic run_event(event_e kind);
  event_count[kind]++;
  case (kind)
    EV_VF_FLR: ring_vf_flr();
    EV_READER_FLR: reader_vf_flr();
    EV_ATS: ats_toggle();
    EV_FAULT: translation_fault();
    EV_INVAL: explicit_invalidate();
    EV_BOGUS: agent.send_bogus(pick_ring_vf());
    EV_MASTER: master_toggle();
    EV_HEALTH_SOFT: soft_fault();
    EV_HEALTH_HARD: hard_fault();
    EV_RECOVER: recover_healthy();
    EV_ZERO_ONE: zeroize(0);
    EV_ZERO_ALL: zeroize(1);
    EV_DROUGHT: drought();
    EV_BACKPRESSURE: backpressure();
    EV_POOL_ECC: pool_ecc();
    EV_KAT: kat_events();
    EV_ERRQ_FULL: errq_full();
    EV_RING_DED: ring_entry_ded();
    default: config_write();
  endcase
endtask

task automatic event_loop(longint pf_flr_at);
  event_e order[$];
  for (int k = 0; k < EV_KINDS; k++) order.push_back(event_e'(k));
  for (int i = order.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    event_e t = order[i];
    order[i] = order[j];
    order[j] = t;
  end
  while (vif.cycle < run_stop - 20000) begin
    repeat ($urandom_range(3500, 1000)) @(posedge clk);
    if (pf_flrs == 0 && vif.cycle >= pf_flr_at) begin
      pf_flr();
      continue;
    end
    if (order.size() > 0) run_event(order.pop_front());
    else run_event(event_e'($urandom_range(EV_KINDS - 1)));
  end
endtask

// END OF RUN
// No translation request for two timeouts, so no retry can still be due
task automatic translation_quiet();
  longint seen = agent.requests_seen;
  longint last_change = vif.cycle;
  longint start = vif.cycle;
  while (vif.cycle < last_change + 2 * agent.timeout + 500 && vif.cycle < start + 100000) begin
    @(posedge clk);
    if (agent.requests_seen != seen || agent.pending.size() > 0 || agent.rx_queue.size() > 0) begin
      seen = agent.requests_seen;
      last_change = vif.cycle;
    end
  end
  check(vif.cycle < start + 100000,
        "translation requests still sent 100,000 cycles into the drain");
endtask

task automatic expect_stat(int f, bit [15:0] off, longint expected, string name);
  bit [31:0] value;
  read_own(f, off, value);
  stats_compared++;
  check(value == expected[31:0], $sformatf(
        "function %0d %s reads %0d, expected %0d", f, name, value, expected));
endtask

// Counters the reference model predicts exactly once nothing is in flight
task automatic final_statistics();
  bit [31:0] value;
  ref_model.quiescent = 1;
  for (int f = 0; f < CM_NFUNC; f++) begin
    foreach (ring_vfs[i]) if (ring_vfs[i] == f) ring_counters(f);
    expect_stat(f, CM_FN_READS, ref_model.window_cpls[f], "FN_READS");
    expect_stat(f, CM_FN_BUSY, ref_model.busy_cpls[f], "FN_BUSY");
    expect_stat(f, CM_FN_HELD, 0, "FN_HELD");
    if (!ref_model.ring_fed[f])
      expect_stat(f, CM_FN_WORDS, ref_model.words_seen[f] + ded_since_flr[f], "FN_WORDS");
    expect_stat(f, CM_FN_DED, ded_since_flr[f], "FN_DED");
    read_reg(f, CM_FN_ID, value);
    stats_compared++;
  end
  expect_stat(0, CM_HRT_BUSY, ref_model.busy_total, "HRT_BUSY");
  expect_stat(0, CM_HRT_EXPIRED, ref_model.expired_cpls, "HRT_EXPIRED");
  expect_stat(0, CM_GLB_ERR_SENT, ref_model.err_records, "GLB_ERR_SENT");
  expect_stat(0, CM_GLB_ERR_OVF, ref_model.ovf_records, "GLB_ERR_OVF");
  expect_stat(0, CM_POOL_DED, pool_ded, "POOL_DED");
  expect_stat(0, CM_POOL_SEC, pool_sec, "POOL_SEC");
  expect_stat(0, CM_ATC_REQS, agent.requests_seen - atc_reqs_base, "ATC_REQS");
  expect_stat(0, CM_ATC_INVALS, agent.inval_cpls - atc_invals_base, "ATC_INVALS");
  for (int s = 0; s < CM_NSRC; s++) begin
    expect_stat(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_SAMPLES, noise.source[s].samples, $sformatf(
                "SRC_SAMPLES(%0d)", s));
    read_own(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_FAILS, value);
    check(value >= source_fails[s], $sformatf(
          "SRC_FAILS(%0d) reads %0d after %0d faults took it out of HEALTHY",
          s,
          value,
          source_fails[s]
          ));
  end
  read_reg(0, CM_ATC_TIMEOUT, value);
  check(value == timeout_cycles, $sformatf(
        "ATC_TIMEOUT reads %0d at the end, %0d written", value, timeout_cycles));
  readbacks++;
endtask

// Every class the test means to run must have happened
task automatic class_counts();
  int lengths[CM_RD_MAX_DW+1];
  int missing[$];
  string line = "";
  int malformed = bad_sent[BAD_DATA_BEATS] + bad_sent[BAD_4K_CROSS] + bad_sent[BAD_BYTE_ENABLES];
  int unsupported = bad_sent[BAD_PREFIX] + bad_sent[BAD_TYPE] + bad_sent[BAD_MESSAGE] +
      bad_sent[BAD_NO_FUNCTION] + bad_sent[BAD_UNMAPPED];
  foreach (ref_model.window_log[i]) begin
    cm_expect e = ref_model.window_log[i];
    if (e.seen) lengths[e.req.len]++;
  end
  for (int len = 1; len <= CM_RD_MAX_DW; len++) begin
    line = {line, $sformatf(" %0d:%0d", len, lengths[len])};
    if (lengths[len] == 0) missing.push_back(len);
  end
  $display("classes: window reads by length%s", line);
  $display(
      "classes: window reads 1 DW %0d, 2-4 DW %0d, 5-8 DW %0d, 9-15 DW %0d, 16 DW %0d", lengths[1],
      lengths[2] + lengths[3] + lengths[4], lengths[5] + lengths[6] + lengths[7] + lengths[8],
      lengths[9] + lengths[10] + lengths[11] + lengths[12] + lengths[13] + lengths[14] + lengths[15],
      lengths[16]);
  $display("classes: %0d busy, %0d expired, %0d reset completions, %0d register reads checked",
           ctrl.busy_seen, ctrl.expired_seen, ctrl.reset_seen, ctrl.reg_reads_checked);
  $display("classes: ring entries %0d translated, %0d untranslated, %0d write-backs, %0d messages",
           agent.translated_writes, agent.untranslated_entries, host.write_backs_seen,
           host.messages_seen);
  $display(
      "classes: translation answers %0d ok, %0d W clear, %0d UR, %0d CA, %0d none, %0d late, %0d forced",
      agent.answers_of[XLAT_OK], agent.answers_of[XLAT_WCLEAR], agent.answers_of[XLAT_UR],
      agent.answers_of[XLAT_CA], agent.answers_of[XLAT_NONE], agent.answers_of[XLAT_LATE],
      forced_faults);
  $display(
      "classes: %0d invalidates (%0d explicit), %0d completions, %0d remaps, %0d pages revoked, %0d ATS on, %0d ATS off, %0d ring restarts",
      agent.invals_sent, explicit_invals, agent.inval_cpls, agent.remaps, agent.dead_at.size(),
      ats_on_events, ats_off_events, ring_restarts);
  $display(
      "classes: %0d VF FLRs, %0d PF FLRs, %0d VF Enable cycles, %0d health faults, %0d recovers, %0d zeroizes",
      vf_flrs, pf_flrs, vf_enable_cycles, health_faults, recovers, zeroizes);
  $display(
      "classes: %0d malformed, %0d poisoned, %0d unsupported, %0d access-rule requests, %0d bogus completions",
      malformed, bad_sent[BAD_POISONED], unsupported, bad_sent[BAD_ACCESS_RULE],
      event_count[EV_BOGUS]);
  $display(
      "classes: %0d register writes, %0d read back, %0d statistics compared, %0d droughts, %0d backpressure changes, %0d posted credit holds",
      reg_writes, readbacks, stats_compared, event_count[EV_DROUGHT], event_count[EV_BACKPRESSURE],
      posted_holds);

  $display(
      "classes: %0d mid-window recovers, %0d source state changes after boot (%0d PF vector 0 messages), %0d known-answer passes, %0d failures (%0d PF vector 1 messages)",
      mid_window_recovers, state_changes, pf_vector0_seen + host.msix[0].messages[0], kat_passes,
      kat_failures, pf_vector1_seen);
  $display(
      "classes: %0d double errors in a held read, %0d in stored words, %0d in ring entries, %0d single-bit errors",
      ded_held, ded_stored, ring_deds, sec_words);
  $display(
      "classes: %0d error queues filled, %0d overflow records after them, %0d PF vector 1 messages from errors that found the queue full",
      errq_fills, errq_ovf_records, errq_vector1);
  $display("classes: %0d requests next to an FLR edge answered as in FLR, %0d as outside it",
           ctrl.flr_either_ur, ctrl.flr_either_kept);

  check(missing.size() == 0, $sformatf("no completed window read of length %p", missing));
  check(ctrl.busy_seen > 0, "no read found the tracker full");
  check(ctrl.expired_seen > 0, "no held read reached its deadline");
  check(agent.translated_writes > 0, "no ring entry with ATS on");
  check(agent.untranslated_entries > 0, "no ring entry with ATS off");
  check(host.write_backs_seen > 0 && host.messages_seen > 0, "no write-back or no ring message");
  check(agent.answers_of[XLAT_WCLEAR] > 0, "no translation answered with W clear");
  check(agent.answers_of[XLAT_UR] > 0, "no translation answered UR");
  check(agent.answers_of[XLAT_CA] > 0, "no translation answered CA");
  check(agent.answers_of[XLAT_NONE] > 0, "no translation left unanswered");
  check(agent.inval_cpls > 0 && agent.remaps > 0, "no invalidate of a remapped page completed");
  check(agent.dead_at.size() > 0, "no host page revoked, so no write was judged against one");
  check(ats_on_events > 0 && ats_off_events > 0, "ATS enable not toggled both ways");
  check(vf_flrs > 0 && pf_flrs > 0 && vf_enable_cycles > 0, "no VF FLR, PF FLR or VF Enable cycle");
  check(health_faults > 0, "no health fault took a source out of HEALTHY");
  check(recovers > 0, "no PF recover");
  check(mid_window_recovers > 0, "no recover inside a window");
  check(state_changes > 0 && pf_vector0_seen + host.msix[0].messages[0] > 0,
        "no PF vector 0 message");
  check(kat_passes > 0 && kat_failures > 0 && pf_vector1_seen > 0,
        "no known-answer rerun that passed, or none that failed with a PF vector 1 message");
  check(ded_held > 0, "no double error in the word a held read was about to take");
  check(ded_stored > 0, "no double error in a stored pool word");
  check(sec_words > 0, "no single-bit error in a pool word");
  check(ring_deds > 0, "no double error in a staged ring entry");
  check(errq_fills > 0 && errq_ovf_records > 0 && errq_vector1 > 0,
        "no error that found the queue full, so no overflow record or PF vector 1 message");
  check(ctrl.flr_either_ur + ctrl.flr_either_kept > 0, "no request next to an FLR edge");
  check(zeroizes > 0, "no zeroize");
  check(
      malformed > 0 && bad_sent[BAD_POISONED] > 0 && unsupported > 0 &&
            bad_sent[BAD_ACCESS_RULE] > 0,
      "an error class was never sent");
  check(posted_holds > 0, "posted credits never withheld");
  check(reg_writes > 0 && readbacks > 0 && stats_compared > 0 && ctrl.reg_reads_checked > 0,
        "no register traffic");
endtask

// RANDOM TEST
task automatic test_random();
  longint run_cycles = 250000;
  int vfs[$];
  int rings;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  random_backpressure();
  ctrl.err_ready_pct = $urandom_range(100, 50);
  for (int s = 0; s < CM_NSRC; s++) begin
    source_pct[s] = $urandom_range(100, 85);
    noise.source[s].valid_pct = source_pct[s];
    noise.source[s].one_permille = $urandom_range(550, 450);
  end
  boot($urandom());
  agent.latency_min = 20;
  agent.latency_max = $urandom_range(3000, 300);
  agent.answer_pct = '{
      90,
      $urandom_range(3),
      $urandom_range(3),
      $urandom_range(3),
      $urandom_range(2),
      $urandom_range(2)
  };
  agent.s_pct = 25;
  agent.u_pct = 2;
  timeout_cycles = $urandom_range(8192, 2048);
  inval_gap = $urandom_range(6000, 1500);
  $display("%s: translation latency up to %0d, timeout %0d, answers %p, invalidates every %0d",
           test_name, agent.latency_max, timeout_cycles, agent.answer_pct, inval_gap);
  wait_healthy(4'hF, 30000);
  pf_msix = new(guest[0], host);
  control = new(ctrl, 0);
  control.rid = 16'h0A00;
  pf_msix_on(1);
  program_timeout();

  // Roles: four to six ring VFs and ten reading VFs, picked at random
  for (int f = 1; f <= CM_NVF; f++) vfs.push_back(f);
  for (int i = vfs.size() - 1; i > 0; i--) begin
    int j = $urandom_range(i);
    int t = vfs[i];
    vfs[i] = vfs[j];
    vfs[j] = t;
  end
  rings = 4 + $urandom_range(2);
  for (int i = 0; i < rings; i++) ring_vfs.push_back(vfs[i]);
  for (int i = 6; i < 16; i++) reader_vfs.push_back(vfs[i]);

  // Readers on low weights so that the rings cross pages
  reader_weight[0] = $urandom_range(3, 1);
  reader_limit[0]  = CM_HRT_LIMIT_DEF;
  set_weight(0, reader_weight[0]);
  foreach (reader_vfs[i]) begin
    int f = reader_vfs[i];
    reader_weight[f] = $urandom_range(3, 1);
    reader_limit[f] = $urandom_range(CM_HRT_LIMIT_MAX, CM_HRT_LIMIT_MIN);
    guest[f].max_inflight = $urandom_range(8, 2);
    guest[f].random_be = $urandom_range(1);
    reader_config(f);
  end
  guest[0].max_inflight = 4;

  traffic_on = 1;
  run_stop = vif.cycle + run_cycles;
  foreach (ring_vfs[i]) begin
    int f = ring_vfs[i];
    ring_k[f] = $urandom_range(10, 7);
    ring[f].high = $urandom_range(1);
    ring[f].gap_min = $urandom_range(200, 10);
    ring[f].gap_max = ring[f].gap_min + $urandom_range(1500);
    vif.ats_en[f] = i == 0 ? 1'b1 : i == 1 ? 1'b0 : $urandom_range(3) != 0;
    $display("%s: VF %0d ring 2^%0d, ATS %s", test_name, f, ring_k[f],
             vif.ats_en[f] ? "on" : "off");
  end
  $display("%s: reading VFs %p", test_name, reader_vfs);

  foreach (ring_vfs[i]) begin
    automatic int g = ring_vfs[i];
    fork
      ring_life(g);
    join_none
    if ($urandom_range(3) == 0) begin
      fork
        read_loop(g, 2, 16, 800);
      join_none
    end
    if ($urandom_range(1)) begin
      fork
        register_loop(g, 600);
      join_none
    end
  end
  foreach (reader_vfs[i]) begin
    automatic int g = reader_vfs[i];
    fork
      read_loop(g, 1, CM_RD_MAX_DW, $urandom_range(1500, 100));
    join_none
    if ($urandom_range(3) == 0) begin
      fork
        register_loop(g, 800);
      join_none
    end
  end
  fork
    read_loop(0, 1, CM_RD_MAX_DW, 500);
    register_loop(0, 150);
    bad_loop(100, 1500);
  join_none
  agent.inval_gap = inval_gap;

  event_loop(vif.cycle + $urandom_range(run_cycles * 6 / 10, run_cycles * 4 / 10));
  while (vif.cycle < run_stop) @(posedge clk);

  // DRAIN
  agent.inval_gap = 0;
  paused = 0;
  for (int f = 1; f < CM_NFUNC; f++) vif.bus_master_en[f] = 1'b1;
  repeat (8000) @(posedge clk);
  quiesce(40000);
  wait_invals(-1, 40000, "drain");
  translation_quiet();
  repeat (500) @(posedge clk);
  final_statistics();
  class_counts();
endtask
