// HL_QUARANTINE
// Samples of one window up to the failing one, then the sample after it
function automatic void rct_pattern(int position, ref bit pattern[$]);
  bit value = $urandom_range(1);
  pattern.delete();
  for (int i = 0; i < position - CM_HEALTH_RCT_CUTOFF; i++) pattern.push_back($urandom_range(1));
  pattern.push_back(!value);
  repeat (CM_HEALTH_RCT_CUTOFF) pattern.push_back(value);
  pattern.push_back(!value);
endfunction

// Samples unlike the first are spread evenly, so no run nears the repetition
// cutoff
function automatic void apt_pattern(int position, ref bit pattern[$]);
  bit value = $urandom_range(1);
  int others = position + 1 - CM_HEALTH_APT_CUTOFF;
  pattern.delete();
  pattern.push_back(value);
  for (int i = 1; i < position; i++)
  pattern.push_back(
      (i * others) / (position - 1) != ((i - 1) * others) / (position - 1) ? !value : value);
  pattern.push_back(value);
endfunction

// Forked tasks keep their results at module level, because Verilator refuses
// a ref argument in them
longint quar_polls_stop;
cm_req polls[$];
cm_req reads[$];

task automatic poll_quars(int s);
  cm_req r;
  guest[0].max_inflight = 8;
  while (vif.cycle < quar_polls_stop) begin
    guest[0].reg_read(CM_SRC_STATS + 16'(16 * s) + CM_SRC_QUARS, 1, r);
    polls.push_back(r);
    watch(r);
    repeat ($urandom_range(6, 2)) @(posedge clk);
  end
endtask

// One failure at a window position. The quarantine is observed through
// SRC_QUARS, and a read accepted on RX more than 64 cycles after the failing
// sample's input cycle must return the new count.
task automatic quarantine_once(int s, bit apt, int position, output longint bound_low,
                               output longint bound_high);
  bit pattern[$];
  bit [31:0] quars;
  bit [31:0] fails;
  bit [31:0] fails_after;
  bit [31:0] qdrops;
  bit [31:0] qdrops_after;
  bit [31:0] states;
  longint fail_cycle;
  longint old_last = 0;
  longint new_first = 0;
  longint window;
  wait_healthy(4'b0001 << s, 30000);
  src_stat(s, CM_SRC_QUARS, quars);
  src_stat(s, CM_SRC_FAILS, fails);
  peek_reg(0, CM_CND_QDROPS, qdrops);
  if (apt) apt_pattern(position, pattern);
  else rct_pattern(position, pattern);

  noise.source[s].valid_pct = 100;
  wait_window_start(s);
  window = noise.source[s].samples / CM_WINDOW_SAMPLES;
  quar_polls_stop = vif.cycle + position + 400;
  polls.delete();
  fork
    poll_quars(s);
  join_none
  drive_samples(s, pattern, position, fail_cycle);
  if (!apt && position == CM_WINDOW_SAMPLES - 1)
    expect_line($sformatf("LASTFAIL %0d %0d %0d", noise.epoch, s, window));
  while (vif.cycle < quar_polls_stop + 10) @(posedge clk);
  foreach (polls[i]) begin
    wait_done(polls[i], 4000);
    if (polls[i].first_dw == quars && polls[i].arrival > old_last) old_last = polls[i].arrival;
    if (polls[i].first_dw == quars + 1 && (new_first == 0 || done_cycle(polls[i]) < new_first))
      new_first = done_cycle(polls[i]);
    check(polls[i].first_dw == quars || polls[i].first_dw == quars + 1, $sformatf(
          "SRC_QUARS(%0d) read %0d, %0d before the failure", s, polls[i].first_dw, quars));
  end
  bound_low  = old_last - fail_cycle;
  bound_high = new_first - fail_cycle;
  check(new_first != 0, $sformatf(
        "source %0d: SRC_QUARS never counted the %s failure at window sample %0d",
        s,
        apt ? "adaptive-proportion" : "repetition-count",
        position
        ));
  check(old_last <= fail_cycle + 64, $sformatf(
        "source %0d: a read accepted %0d cycles after the failing sample still saw SRC_QUARS %0d",
        s,
        old_last - fail_cycle,
        quars
        ));

  // State, failure count and the digest drop
  peek_reg(0, CM_SRC_STATE, states);
  check(src_state(states, s) == CM_SRC_DEGRADED, $sformatf(
        "source %0d state %0d after one failure", s, src_state(states, s)));
  src_stat(s, CM_SRC_FAILS, fails_after);
  check(fails_after == fails + 1, $sformatf(
        "SRC_FAILS(%0d) %0d after one failure, %0d before", s, fails_after, fails));
  peek_reg(0, CM_CND_QDROPS, qdrops_after);
  $display(
      "%s: source %0d %s failure at window sample %0d (window %0d, cycle %0d): SRC_QUARS counted after %0d and by %0d cycles, %0d polls, CND_QDROPS +%0d so far",
      test_name, s, apt ? "adaptive-proportion" : "repetition-count", position, window, fail_cycle,
      bound_low, bound_high, polls.size(), qdrops_after - qdrops);
endtask

task automatic test_hl_quarantine();
  longint low;
  longint high;
  longint worst_low = 0;
  longint worst_high = 0;
  bit [31:0] value;
  int quars;
  bit [31:0] qdrops;
  boot(16'h0200);
  random_backpressure();
  wait_healthy(SRC_ALL, 20000);

  // Rings on two VFs, held reads on two others
  start_ring(1, 8, 8);
  start_ring(2, 7, 0);
  traffic_on = 1;
  for (int f = 3; f <= 4; f++) begin
    guest[f].max_inflight = 2;
    fork
      automatic int g = f;
      read_loop(g, 2, 16, 40);
    join_none
  end
  repeat (2000) @(posedge clk);

  // Both tests at the last sample and at random positions
  for (int i = 0; i < 10; i++) begin
    bit apt = i % 2;
    int low_limit = apt ? CM_HEALTH_APT_CUTOFF + 40 : CM_HEALTH_RCT_CUTOFF + 1;
    int position = i < 2 ? CM_WINDOW_SAMPLES - 1 : $urandom_range(CM_WINDOW_SAMPLES - 1, low_limit);
    int s = $urandom_range(CM_NSRC - 1);
    quarantine_once(s, apt, position, low, high);
    if (low > worst_low) worst_low = low;
    if (high > worst_high) worst_high = high;
  end
  wait_healthy(SRC_ALL, 30000);
  repeat (3000) @(posedge clk);
  quiesce(30000);

  // A digest may wait behind one the pool manager holds, so its drop is
  // counted late. Windows failing on their last sample were handed over whole.
  quars = 0;
  for (int s = 0; s < CM_NSRC; s++) begin
    src_stat(s, CM_SRC_QUARS, value);
    quars += value;
  end
  peek_reg(0, CM_CND_QDROPS, qdrops);
  check(quars == 10, $sformatf("SRC_QUARS %0d in all sources after 10 failures", quars));
  check(qdrops >= 2 && qdrops <= quars, $sformatf(
        "CND_QDROPS %0d after %0d quarantines, 2 of them on a window's last sample", qdrops, quars
        ));
  $display(
      "hl_quarantine: 10 failures, the last read with the old SRC_QUARS at most %0d cycles after the failing sample, the new count returned by %0d, CND_QDROPS %0d",
      worst_low, worst_high, qdrops);
  for (int f = 1; f <= 2; f++)
    $display("hl_quarantine: VF %0d ring %0d entries", f, host.ring[f].stat_entries);
endtask

// HL_ALL_FAILED
task automatic keep_reads(int f);
  cm_req r;
  while (traffic_on) begin
    window_read(f, $urandom_range(16, 1), r);
    reads.push_back(r);
    watch(r);
    repeat ($urandom_range(40)) @(posedge clk);
  end
endtask

longint pf_vector0_base;
int state_changes;

// Every change is sent before the next, so none merges with another
task automatic expect_change(int s, int state, int timeout);
  bit [31:0] value;
  longint start;
  wait_state(s, state, timeout);
  state_changes++;
  start = vif.cycle;
  while (pf_messages(
      0
  ) < pf_vector0_base + state_changes && vif.cycle < start + 1000)
    @(posedge clk);
  check(pf_messages(0) == pf_vector0_base + state_changes, $sformatf(
        "source %0d entered state %0d: %0d PF vector 0 messages for %0d state changes",
        s,
        state,
        pf_messages(
            0
        ) - pf_vector0_base,
        state_changes
        ));
  peek_reg(0, CM_SRC_EVENT, value);
  check(value[s], $sformatf("SRC_EVENT %h after source %0d changed state", value, s));
endtask

task automatic entries_settle(int f, int quiet, int timeout, output longint count);
  longint start = vif.cycle;
  longint last_change = vif.cycle;
  count = host.ring[f].entries;
  while (vif.cycle < last_change + quiet && vif.cycle < start + timeout) begin
    @(posedge clk);
    if (host.ring[f].entries != count) begin
      count = host.ring[f].entries;
      last_change = vif.cycle;
    end
  end
  check(vif.cycle < start + timeout, $sformatf(
        "VF %0d ring still taking %0d cycles after every source failed", f, timeout));
endtask

task automatic test_hl_all_failed();
  bit [31:0] value;
  longint all_failed_at;
  longint frozen[3];
  longint slowest = 0;
  int checked = 0;
  int late = 0;
  int wrong_state = 0;
  boot(16'h0300);
  random_backpressure();
  pf_msix_on();
  wait_healthy(SRC_ALL, 20000);
  repeat (500) @(posedge clk);
  write_reg(0, CM_SRC_EVENT, 32'hF);
  pf_vector0_base = pf_messages(0);
  $display("hl_all_failed: %0d PF vector 0 messages during start-up", pf_vector0_base);

  start_ring(1, 7, 4);
  start_ring(2, 8, 0);
  traffic_on = 1;
  for (int f = 3; f <= 6; f++) begin
    guest[f].max_inflight = 4;
    fork
      automatic int g = f;
      keep_reads(g);
    join_none
  end
  wait_entries(1, 4, 30000, "before the failures");

  // Stuck bits, one source at a time
  for (int s = 0; s < CM_NSRC; s++) begin
    @(negedge clk);
    noise.source[s].stuck = s % 2;
    expect_change(s, CM_SRC_DEGRADED, 2000);
    expect_change(s, CM_SRC_FAILED, 4000);
  end
  peek_reg(0, CM_SRC_STATE, value);
  check(value[7:0] == 8'hFF, $sformatf("SRC_STATE %h with every source stuck", value));
  all_failed_at = vif.cycle;

  // Rings take what the pools still hold and then nothing
  for (int f = 1; f <= 2; f++) entries_settle(f, 4000, 30000, frozen[f]);
  repeat (12000) @(posedge clk);
  for (int f = 1; f <= 2; f++) begin
    check(
        host.ring[f].entries == frozen[f], $sformatf(
        "VF %0d ring took %0d entries with every source failed", f, host.ring[f].entries - frozen[f]
        ));
    peek_reg(f, CM_RING_STATUS, value);
    check(value[0] && value[3:1] == 0, $sformatf(
          "VF %0d RING_STATUS %h with every source failed", f, value));
  end

  // PF recover of source 2, then start-up
  @(negedge clk);
  noise.source[2].stuck = -1;
  write_reg(0, CM_SRC_CTRL, 32'h1 << 2);
  expect_change(2, CM_SRC_STARTUP, 200);
  expect_change(2, CM_SRC_HEALTHY, 8000);
  for (int f = 1; f <= 2; f++) wait_entries(f, frozen[f] + 2, 20000, "after recover");
  traffic_on = 0;
  wait_idle(6000);

  // Reads that arrived with every source failed
  foreach (reads[i]) begin
    longint at = done_cycle(reads[i]);
    if (reads[i].arrival < all_failed_at || reads[i].arrival > all_failed_at + 16000) continue;
    checked++;
    if (!reads[i].done || at - reads[i].arrival > 2000) late++;
    if (reads[i].header_dw[15:8] != 8'hFF && reads[i].len > 1) wrong_state++;
    if (at - reads[i].arrival > slowest) slowest = at - reads[i].arrival;
  end
  check(checked > 50, $sformatf("only %0d reads while every source failed", checked));
  check(late == 0, $sformatf("%0d of %0d reads took over 2,000 cycles", late, checked));
  check(wrong_state == 0, $sformatf(
        "%0d of %0d headers without every source FAILED", wrong_state, checked));
  quiesce(30000);
  check(pf_messages(0) == pf_vector0_base + state_changes, $sformatf(
        "%0d PF vector 0 messages for %0d state changes",
        pf_messages(
            0
        ) - pf_vector0_base,
        state_changes
        ));
  $display(
      "hl_all_failed: %0d state changes, %0d PF vector 0 messages; %0d reads with every source failed, slowest %0d cycles; rings held at %0d and %0d entries",
      state_changes, pf_messages(0) - pf_vector0_base, checked, slowest, frozen[1], frozen[2]);
endtask

// HL_KAT
// The known-answer vectors are fixed inside the conditioner, so the bench
// breaks the test by forcing one bit of the round logic (health_paths.svh)
task automatic kat_result(bit [3:0] expected, string what, output longint took);
  bit [31:0] value;
  longint start = vif.cycle;
  peek_reg(0, CM_CND_STATUS, value);
  while (value[CM_CND_ST_KAT_BUSY] && vif.cycle < start + 8000) begin
    repeat (20) @(posedge clk);
    peek_reg(0, CM_CND_STATUS, value);
  end
  took = vif.cycle - start;
  check(value[3:0] == expected, $sformatf(
        "%s: CND_STATUS %h after %0d cycles, expected %h", what, value, took, expected));
endtask

task automatic kat_rerun(bit [3:0] expected, string what);
  longint took;
  write_reg(0, CM_CND_CTRL, 32'h1 << CM_CND_CTRL_KAT_RUN);
  kat_result(expected, what, took);
  $display("hl_kat: %s, CND_STATUS settled %0d cycles after the write", what, took);
endtask

task automatic wait_pf_messages(int v, int count, int timeout, string what);
  longint start = vif.cycle;
  while (pf_messages(v) < count && vif.cycle < start + timeout) @(posedge clk);
  repeat (200) @(posedge clk);
  check(pf_messages(v) == count, $sformatf(
        "%s: %0d PF vector %0d messages, expected %0d", what, pf_messages(v), v, count));
endtask

task automatic check_stopped(longint from, longint empty_from, string what);
  int flagged = 0;
  int with_data = 0;
  int seen = 0;
  int count = reads.size();  // the readers keep adding to the queue
  for (int i = 0; i < count; i++) begin
    if (reads[i].arrival < from) continue;
    wait_done(reads[i], 4000);
    seen++;
    if (reads[i].header_dw[CM_EH_CND_OK]) flagged++;
    if (reads[i].arrival >= empty_from && reads[i].header_dw[7:0] != 0) with_data++;
  end
  check(seen > 20, $sformatf("%s: only %0d reads", what, seen));
  check(flagged == 0, $sformatf(
        "%s: %0d of %0d reads with the conditioner-delivering flag", what, flagged, seen));
  check(with_data == 0, $sformatf("%s: %0d reads with entropy", what, with_data));
  $display("hl_kat: %s: %0d reads, none with entropy or the delivering flag", what, seen);
endtask

task automatic test_hl_kat();
  bit [31:0] value;
  bit [31:0] pba;
  longint took;
  longint failed_at;
  longint frozen;
  int fresh = 0;
  ctrl.expect_internal(0, CM_ERR_UNCORR_INT, 3);

  // Failure at reset
  kat_break(1);
  boot(16'h0400);
  random_backpressure();
  kat_result(4'b0100, "known-answer test at reset", took);
  $display("hl_kat: known-answer test at reset failed, CND_STATUS settled %0d cycles after reset",
           took);
  ring[0].program_msix();
  repeat (20) @(posedge clk);
  peek_reg(0, CM_PBA_LO, pba);
  check(pba[1:0] == 2'b10, $sformatf("PF PBA %h before MSI-X was enabled", pba));
  $display("hl_kat: PF PBA %h with MSI-X off", pba);
  vif.msix_en[0] = 1'b1;
  wait_pf_messages(1, 1, 1000, "failure at reset");
  wait_healthy(SRC_ALL, 20000);
  $display("hl_kat: sources healthy at cycle %0d", vif.cycle);
  start_ring(1, 7, 4);
  $display("hl_kat: VF 1 ring enabled at cycle %0d", vif.cycle);
  traffic_on = 1;
  for (int f = 3; f <= 4; f++) begin
    guest[f].max_inflight = 3;
    fork
      automatic int g = f;
      keep_reads(g);
    join_none
  end
  failed_at = vif.cycle;
  repeat (8000) @(posedge clk);
  check(host.ring[1].entries == 0, $sformatf(
        "VF 1 ring took %0d entries after a failed known-answer test", host.ring[1].entries));
  peek_reg(0, CM_CND_DIGESTS, value);
  check(value == 0, $sformatf("CND_DIGESTS %0d after a failed known-answer test", value));
  check_stopped(failed_at, failed_at, "failure at reset");
  check(count_records(0, CM_ERR_UNCORR_INT, 0) == 1 && err_log.size() == 1, $sformatf(
        "%0d error records after the failure at reset, %0d of them the PF's uncorrectable",
        err_log.size(),
        count_records(
            0, CM_ERR_UNCORR_INT, 0
        )
        ));

  // Rerun, still broken
  kat_rerun(4'b0100, "rerun still broken");
  wait_pf_messages(1, 2, 1000, "failed rerun");
  check(count_records(0, CM_ERR_UNCORR_INT, 0) == 2, $sformatf(
        "%0d uncorrectable records after the failed rerun", count_records(0, CM_ERR_UNCORR_INT, 0)
        ));
  check(host.ring[1].entries == 0, "VF 1 ring took entries after the failed rerun");

  // Rerun, repaired
  kat_break(0);
  kat_rerun(4'b1010, "rerun repaired");
  wait_entries(1, 4, 20000, "after the passing rerun");
  repeat (3000) @(posedge clk);
  foreach (reads[i]) if (reads[i].done && reads[i].header_dw[7:0] != 0) fresh++;
  check(fresh > 0, "no read got entropy after the passing rerun");

  // Failure on a rerun with words in the pools. Those words passed an
  // earlier test and may still be read, so only reads that arrive once the
  // pools have drained must be empty. The sources pause first because the
  // forced bit would also corrupt windows that finish during the rerun.
  set_sources(SRC_ALL, 0);
  repeat (1500) @(posedge clk);
  ctrl.old_words_ok = 1;
  kat_break(1);
  kat_rerun(4'b0100, "rerun broken with words in the pools");
  set_sources(SRC_ALL, 100);
  failed_at = vif.cycle;
  wait_pf_messages(1, 3, 1000, "failed rerun while delivering");
  entries_settle(1, 3000, 20000, frozen);
  repeat (6000) @(posedge clk);
  check(
      host.ring[1].entries == frozen, $sformatf(
      "VF 1 ring took %0d entries after the known-answer test failed", host.ring[1].entries - frozen
      ));
  check_stopped(failed_at, failed_at + 3000, "failure on a rerun");
  check(count_records(0, CM_ERR_UNCORR_INT, 0) == 3 && err_log.size() == 3, $sformatf(
        "%0d error records after three failures", err_log.size()));

  // Repaired again, and delivery resumes
  ctrl.old_words_ok = 0;
  kat_break(0);
  kat_rerun(4'b1010, "second repair");
  wait_entries(1, frozen + 4, 20000, "after the second repair");
  traffic_on = 0;
  quiesce(30000);
  check(pf_messages(1) == 3, $sformatf("%0d PF vector 1 messages for 3 failures", pf_messages(1)));
  $display("hl_kat: 3 failures, %0d error records, %0d PF vector 1 messages, %0d ring entries",
           err_log.size(), pf_messages(1), host.ring[1].stat_entries);
endtask

// HL_ERRORS
typedef struct {
  int func;
  int kind;
  bit hdr_valid;
} record_exp_t;

task automatic expect_record(ref record_exp_t list[$], input int func, input int kind,
                             input bit hdr_valid);
  record_exp_t x;
  x.func = func;
  x.kind = kind;
  x.hdr_valid = hdr_valid;
  list.push_back(x);
endtask

task automatic settle(int cycles);
  wait_idle(6000);
  repeat (cycles) @(posedge clk);
endtask

task automatic test_hl_errors();
  cm_req r;
  bit [31:0] value;
  bit [31:0] level;
  record_exp_t queued[$];
  bit pending[int];  // func * 8 + type of errors that found the queue full
  int keys[$];
  int records;
  int overflow_records = 0;
  longint first_overflow;
  longint vector1_before;
  boot(16'h0500);
  random_backpressure();
  pf_msix_on();
  ctrl.ded_possible = 1;
  ctrl.expect_internal(5, CM_ERR_CORR_INT, 1);
  ctrl.expect_internal(6, CM_ERR_CORR_INT, 1);
  ref_model.ded_expected[5] = 1;
  ref_model.ded_expected[6] = 1;
  wait_healthy(SRC_ALL, 20000);

  // A ring filled while bus mastering is off, and a pool for held reads
  vif.msix_en[6] = 1'b1;
  ring[6].program_msix();
  ring[6].setup(7, 8);
  vif.bus_master_en[6] = 1'b0;
  ring[6].enable();
  wait_level(6, 32, 40000);

  // One word taken, so the next read starts at word 1
  window_read(5, 2, r);
  wait_done(r, 4000);
  wait_level(5, 7, 20000);
  err_hold = 1;

  // Double error in a held read of VF 5
  read_reg(5, CM_FN_LEVEL, level);
  pool_flip(5 / CM_BANK_FUNCS, pool_addr(5, 3), 39'h00_0000_0201);
  window_read(5, 16, r);
  wait_done(r, 4000);
  expect_line("DROP 0 5 3");
  expect_record(queued, 5, CM_ERR_CORR_INT, 0);
  settle(100);

  // Double error in a ring entry of VF 6
  pool_flip(6 / CM_BANK_FUNCS, pool_addr(6, 5), 39'h00_0000_0201);
  host.ded_discard(6);
  vif.bus_master_en[6] = 1'b1;
  fork
    ring[6].run(vif.cycle + 20000);
  join_none
  wait_entries(6, 2, 4000, "after the double error");
  expect_record(queued, 6, CM_ERR_CORR_INT, 0);
  settle(100);

  // Malformed and poisoned requests fill the queue
  guest[2].bad_request(BAD_4K_CROSS);
  settle(50);
  expect_record(queued, 2, CM_ERR_MALFORMED, 1);
  guest[3].bad_request(BAD_POISONED);
  settle(50);
  expect_record(queued, 3, CM_ERR_POISONED, 1);
  check(err_log.size() == 0, "error record taken while err_ready was low");
  check(vif.err_valid, "no error record offered while the port is stalled");

  // Everything from here goes to the pending bits
  first_overflow = vif.cycle;
  send_rx(xlat_completion(7, 10'h021, 0, 1), CM_ERR_MALFORMED);
  pending[7*8+CM_ERR_MALFORMED] = 1;
  settle(50);
  wait_pf_messages(1, 1, 1000, "first error that found the queue full");
  send_rx(xlat_completion(8, 10'h022, 1, 0), CM_ERR_POISONED);
  pending[8*8+CM_ERR_POISONED] = 1;
  settle(50);
  send_rx(inval_request(9, 5'd3, 0, 1), CM_ERR_MALFORMED);
  pending[9*8+CM_ERR_MALFORMED] = 1;
  settle(50);
  send_rx(inval_request(10, 5'd4, 1, 0), CM_ERR_POISONED);
  pending[10*8+CM_ERR_POISONED] = 1;
  settle(50);
  send_rx(xlat_completion(11, 10'h015, 0, 0), CM_ERR_UNEXP_CPL);
  pending[11*8+CM_ERR_UNEXP_CPL] = 1;
  settle(50);
  guest[2].bad_request(BAD_BYTE_ENABLES);
  pending[2*8+CM_ERR_MALFORMED] = 1;
  settle(50);
  guest[12].bad_request(BAD_POISONED);
  pending[12*8+CM_ERR_POISONED] = 1;
  settle(200);
  check(err_log.size() == 0, "error record taken while err_ready was low");
  check(pf_messages(1) >= 1 && pf_messages(1) <= 7, $sformatf(
        "%0d PF vector 1 messages for 7 errors that found the queue full", pf_messages(1)));

  // Release: the queued records, then one overflow record per pending bit
  foreach (pending[k]) keys.push_back(k);
  keys.sort();
  foreach (keys[i]) expect_record(queued, keys[i] / 8, keys[i] % 8, 0);
  err_hold = 0;
  repeat (400) @(posedge clk);
  check(err_log.size() == queued.size(), $sformatf(
        "%0d records after release, expected %0d", err_log.size(), queued.size()));
  foreach (queued[i]) begin
    bit overflow = i >= CM_ERRQ_DEPTH;
    if (i >= err_log.size()) break;
    check(
        err_log[i].func == queued[i].func && err_log[i].kind == queued[i].kind &&
              err_log[i].hdr_valid == queued[i].hdr_valid && err_log[i].overflow == overflow,
        $sformatf(
        "record %0d: function %0d type %0d header %0d overflow %0d, expected %0d %0d %0d %0d",
        i,
        err_log[i].func,
        err_log[i].kind,
        err_log[i].hdr_valid,
        err_log[i].overflow,
        queued[i].func,
        queued[i].kind,
        queued[i].hdr_valid,
        overflow
        ));
  end
  foreach (err_log[i]) overflow_records += err_log[i].overflow;

  // A ring shutdown reaches the VF's vector 1 and never the error port
  records = err_log.size();
  vector1_before = host.msix[6].messages[1];
  guest[6].reg_write(CM_RING_CONS, 32'd200);
  repeat (2000) @(posedge clk);
  peek_reg(6, CM_RING_STATUS, value);
  check(value[3:1] == CM_CAUSE_DOORBELL && !value[0], $sformatf(
        "VF 6 RING_STATUS %h after a doorbell past the ring", value));
  check(
      host.msix[6].messages[1] == vector1_before + 1, $sformatf(
      "VF 6 vector 1 sent %0d messages for one shutdown", host.msix[6].messages[1] - vector1_before
      ));
  check(err_log.size() == records, $sformatf(
        "%0d error records after a ring shutdown", err_log.size() - records));

  // Counters of the queue
  peek_reg(0, CM_GLB_ERR_SENT, value);
  check(value == err_log.size(), $sformatf(
        "GLB_ERR_SENT %0d, %0d records seen", value, err_log.size()));
  peek_reg(0, CM_GLB_ERR_OVF, value);
  check(value == overflow_records, $sformatf(
        "GLB_ERR_OVF %0d, %0d overflow records seen", value, overflow_records));
  $display(
      "hl_errors: 11 errors, %0d records (%0d overflow) in %0d cycles after release, %0d PF vector 1 messages",
      err_log.size(), overflow_records,
      err_log.size() > 0 ? err_log[$].cycle - err_log[0].cycle + 1 : 0, pf_messages(1));
endtask

// HL_STATS
task automatic expect_counter(int f, bit [15:0] off, longint expected, string name);
  bit [31:0] value;
  peek_reg(f, off, value);
  check(value == expected[31:0], $sformatf(
        "function %0d %s reads %0d, expected %0d", f, name, value, expected));
endtask

task automatic test_hl_stats();
  cm_req r;
  bit [31:0] value;
  bit [31:0] level;
  longint low;
  longint high;
  longint pool_words = 0;
  bit [31:0] digests;
  bit [31:0] discards;
  int readers[3] = '{3, 4, 5};
  boot(16'h0600);
  random_backpressure();
  err_stall_pct = 30;
  pf_msix_on();
  ctrl.ded_possible = 1;
  ctrl.expect_internal(5, CM_ERR_CORR_INT, 1);
  ref_model.ded_expected[5] = 1;
  write_reg(0, CM_HRT_CFG + 16'(4 * 3), 32'd1);
  ref_model.hrt_cfg_prev[3] = 1;
  wait_healthy(SRC_ALL, 20000);

  // Double error in the first held read of VF 5
  window_read(5, 2, r);
  wait_done(r, 4000);
  wait_level(5, 7, 20000);
  pool_flip(5 / CM_BANK_FUNCS, pool_addr(5, 3), 39'h00_0000_0201);
  window_read(5, 16, r);
  wait_done(r, 4000);
  expect_line("DROP 0 5 3");

  // Rings with threshold messages, held reads, and busy reads on VF 3
  start_ring(1, 7, 4);
  start_ring(2, 8, 8);
  traffic_on = 1;
  foreach (readers[i]) begin
    guest[readers[i]].max_inflight = readers[i] == 3 ? 4 : 2;
    fork
      automatic int g = readers[i];
      read_loop(g, 1, 16, 60);
    join_none
  end
  repeat (6000) @(posedge clk);

  // Sources paused, so held reads wait to their deadline
  set_sources(SRC_ALL, 0);
  repeat (5000) @(posedge clk);
  set_sources(SRC_ALL, 100);

  // One health failure, bad requests and an unexpected translation completion
  quarantine_once(1, 0, $urandom_range(CM_WINDOW_SAMPLES - 1, CM_HEALTH_RCT_CUTOFF + 1), low, high);
  guest[2].bad_request(BAD_UNMAPPED);
  guest[7].bad_request(BAD_POISONED);
  guest[7].bad_request(BAD_ACCESS_RULE);
  send_rx(xlat_completion(9, 10'h033, 0, 0), CM_ERR_UNEXP_CPL);
  wait_healthy(SRC_ALL, 30000);
  repeat (4000) @(posedge clk);
  quiesce(30000);
  repeat (200) @(posedge clk);

  // Function counters against the models
  for (int f = 0; f <= 9; f++) begin
    longint words = ref_model.words_seen[f] + (f == 5 ? 1 : 0);
    if (f == 1 || f == 2) begin
      peek_reg(f, CM_RING_DISCARDS, discards);
      words += 16 * (host.ring[f].stat_entries + discards);
      expect_counter(f, CM_RING_ENTRIES, host.ring[f].stat_entries, "RING_ENTRIES");
      expect_counter(f, CM_RING_WBS, host.ring[f].stat_wbs, "RING_WBS");
      expect_counter(f, CM_RING_MSGS, host.ring[f].stat_requests, "RING_MSGS");
      expect_counter(f, CM_RING_SHUTDOWNS, 0, "RING_SHUTDOWNS");
      check(discards == 0, $sformatf("VF %0d RING_DISCARDS %0d", f, discards));
    end
    expect_counter(f, CM_FN_READS, ref_model.window_cpls[f], "FN_READS");
    expect_counter(f, CM_FN_BUSY, ref_model.busy_cpls[f], "FN_BUSY");
    expect_counter(f, CM_FN_HELD, 0, "FN_HELD");
    expect_counter(f, CM_FN_WORDS, words, "FN_WORDS");
    expect_counter(f, CM_FN_DED, f == 5, "FN_DED");
    expect_counter(f, CM_FN_MSGS, host.msix[f].total(), "FN_MSGS");
    peek_reg(f, CM_FN_LEVEL, level);
    pool_words += words + level;
  end
  for (int f = 10; f < CM_NFUNC; f++) begin
    peek_reg(f, CM_FN_WORDS, value);
    peek_reg(f, CM_FN_LEVEL, level);
    pool_words += value + level;
  end

  // Tracker, error queue, pools and translation cache
  expect_counter(0, CM_HRT_BUSY, ref_model.busy_total, "HRT_BUSY");
  expect_counter(0, CM_HRT_EXPIRED, ref_model.expired_cpls, "HRT_EXPIRED");
  expect_counter(0, CM_GLB_ERR_SENT, err_log.size(), "GLB_ERR_SENT");
  expect_counter(0, CM_GLB_ERR_OVF, 0, "GLB_ERR_OVF");
  expect_counter(0, CM_POOL_DED, 1, "POOL_DED");
  expect_counter(0, CM_POOL_SEC, 0, "POOL_SEC");
  expect_counter(0, CM_ATC_REQS, 0, "ATC_REQS");
  expect_counter(0, CM_ATC_MISSES, 0, "ATC_MISSES");
  expect_counter(0, CM_ATC_FAULTS, 0, "ATC_FAULTS");
  expect_counter(0, CM_ATC_INVALS, 0, "ATC_INVALS");
  expect_counter(0, CM_ATC_UNEXP, 1, "ATC_UNEXP");
  expect_counter(0, CM_ATC_SWEEPS, 0, "ATC_SWEEPS");

  // Sources and conditioner. A digest may still wait at the pool manager.
  for (int s = 0; s < CM_NSRC; s++) begin
    expect_counter(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_SAMPLES, noise.source[s].samples,
                   $sformatf("SRC_SAMPLES(%0d)", s));
    expect_counter(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_FAILS, s == 1, $sformatf(
                   "SRC_FAILS(%0d)", s));
    expect_counter(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_QUARS, s == 1, $sformatf(
                   "SRC_QUARS(%0d)", s));
    src_stat(s, CM_SRC_DROPS, value);
    $display("hl_stats: source %0d SRC_DROPS %0d", s, value);
  end
  peek_reg(0, CM_CND_QDROPS, value);
  check(value <= 1, $sformatf("CND_QDROPS %0d after one quarantine", value));
  peek_reg(0, CM_CND_DIGESTS, digests);
  check(8 * longint'(digests) == pool_words || 8 * longint'(digests) == pool_words + 8, $sformatf(
        "CND_DIGESTS %0d, %0d words granted or still in the pools", digests, pool_words));
  $display(
      "hl_stats: %0d digests, %0d words granted or held, %0d window reads (%0d busy, %0d expired), %0d error records, %0d ring entries, %0d messages",
      digests, pool_words, ctrl.window_cpls, ref_model.busy_total, ref_model.expired_cpls,
      err_log.size(), host.ring[1].stat_entries + host.ring[2].stat_entries, host.messages_seen);
endtask

// HL_MASTER_OFF
// A source state change and a failed known-answer test while PF bus
// mastering is off stay pending until it returns
task automatic test_hl_master_off();
  bit [31:0] pba;
  longint took;
  int vector0;
  int vector1;
  ctrl.expect_internal(0, CM_ERR_UNCORR_INT, 1);
  boot(16'h0500);
  random_backpressure();
  pf_msix_on();
  wait_healthy(SRC_ALL, 20000);
  repeat (500) @(posedge clk);
  write_reg(0, CM_SRC_EVENT, 32'hF);
  vector0 = pf_messages(0);
  vector1 = pf_messages(1);
  peek_reg(0, CM_PBA_LO, pba);
  check(pba[1:0] == 2'b00, $sformatf("hl_master_off: PF PBA %h before the events", pba));

  // Reads drain the pools, because a rerun waits for the windows in flight
  traffic_on = 1;
  guest[3].max_inflight = 3;
  fork
    keep_reads(3);
  join_none
  repeat (2000) @(posedge clk);

  // Events with bus mastering off
  vif.bus_master_en[0] = 1'b0;
  repeat (50) @(posedge clk);
  set_sources(SRC_ALL, 0);
  repeat (1500) @(posedge clk);
  ctrl.old_words_ok = 1;
  kat_break(1);
  write_reg(0, CM_CND_CTRL, 32'h1 << CM_CND_CTRL_KAT_RUN);
  kat_result(4'b0100, "hl_master_off: rerun with bus mastering off", took);
  set_sources(SRC_ALL, 100);
  @(negedge clk);
  noise.source[1].stuck = 1;
  wait_state(1, CM_SRC_FAILED, 8000);
  repeat (2000) @(posedge clk);
  check(pf_messages(0) == vector0 && pf_messages(1) == vector1, $sformatf(
        "hl_master_off: %0d vector 0 and %0d vector 1 messages with bus mastering off",
        pf_messages(
            0
        ) - vector0,
        pf_messages(
            1
        ) - vector1
        ));
  peek_reg(0, CM_PBA_LO, pba);
  check(pba[1:0] == 2'b11, $sformatf("hl_master_off: PF PBA %h with bus mastering off", pba));

  // Each pending vector is sent once when bus mastering returns
  vif.bus_master_en[0] = 1'b1;
  wait_pf_messages(0, vector0 + 1, 1000, "hl_master_off: bus mastering back");
  wait_pf_messages(1, vector1 + 1, 1000, "hl_master_off: bus mastering back");
  peek_reg(0, CM_PBA_LO, pba);
  check(pba[1:0] == 2'b00, $sformatf("hl_master_off: PF PBA %h after the messages", pba));
  traffic_on = 0;
  quiesce(30000);
  kat_break(0);
  $display("hl_master_off: PF vector 0 and vector 1 held with bus mastering off, sent once after");
endtask
