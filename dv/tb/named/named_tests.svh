// DR14: SECDED IN THE POOL
task automatic test_dr14_ded();
  cm_req r;
  bit [31:0] value;
  bit [31:0] level;
  int granted;
  set_sideband(1, 16, 16'h0100, 16'h0001, 16'h0001);
  ctrl.ded_possible = 1;
  ctrl.expect_internal(5, CM_ERR_CORR_INT, 1);
  ctrl.expect_internal(9, CM_ERR_CORR_INT, 1);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // Stored word of VF 5 (bank 1)
  window_read(5, 2, r);
  wait_done(r, 4000);
  check(r.header_dw[7:0] == 4, $sformatf(
        "VF 5 first read: header %h, expected one word", r.header_dw));
  repeat (1500) @(posedge clk);
  read_reg(5, CM_FN_LEVEL, level);
  check(level >= 7, $sformatf("VF 5 level %0d after its first refill", level));
  pool_flip(1, pool_addr(5, 3), 39'h00_0000_0201);
  window_read(5, 16, r);
  wait_done(r, 4000);
  granted = level > 15 ? 15 : level;
  check(r.header_dw[7:0] == 4 * (granted - 1), $sformatf(
        "VF 5 read over a double error: header %h, level was %0d", r.header_dw, level));
  expect_line("DROP 0 5 3");
  $display("dr14: VF 5 level %0d, read granted %0d words, %0d bytes delivered", level, granted,
           r.header_dw[7:0]);
  repeat (800) @(posedge clk);

  // Word a waiting read of VF 9 (bank 2) is about to take
  flip_cycle = 0;
  fork
    flip_on_refill(9, 7, 5, 39'h10_0000_0004);
  join_none
  repeat (2) @(posedge clk);
  window_read(9, 16, r);
  wait_done(r, 4000);
  wait (flip_cycle != 0);
  check(flip_cycle > 0 && flip_cycle < r.arrival + 4000, "refill of VF 9 never seen in the bank");
  check(r.header_dw[7:0] == 28, $sformatf(
        "VF 9 held read over a double error: header %h", r.header_dw));
  expect_line("DROP 0 9 5");
  $display("dr14: VF 9 read arrived %0d, word 5 flipped at %0d, %0d bytes delivered", r.arrival,
           flip_cycle, r.header_dw[7:0]);
  repeat (800) @(posedge clk);

  // Single-bit error in VF 13 (bank 3), corrected and delivered
  flip_cycle = 0;
  fork
    flip_on_refill(13, 7, 2, 39'h00_0100_0000);
  join_none
  repeat (2) @(posedge clk);
  window_read(13, 16, r);
  wait_done(r, 4000);
  wait (flip_cycle != 0);
  check(flip_cycle > 0, "refill of VF 13 never seen in the bank");
  check(r.header_dw[7:0] == 32, $sformatf(
        "VF 13 read over a single-bit error: header %h", r.header_dw));
  repeat (1000) @(posedge clk);

  // Counters and reports
  read_reg(5, CM_FN_DED, value);
  check(value == 1, $sformatf("VF 5 FN_DED %0d", value));
  read_reg(9, CM_FN_DED, value);
  check(value == 1, $sformatf("VF 9 FN_DED %0d", value));
  read_reg(13, CM_FN_DED, value);
  check(value == 0, $sformatf("VF 13 FN_DED %0d", value));
  read_reg(0, CM_POOL_DED, value);
  check(value == 2, $sformatf("POOL_DED %0d", value));
  read_reg(0, CM_POOL_SEC, value);
  check(value == 1, $sformatf("POOL_SEC %0d", value));
  foreach (internal_errors[k])
    check(k == 5 * 8 + CM_ERR_CORR_INT || k == 9 * 8 + CM_ERR_CORR_INT, $sformatf(
          "internal error record for function %0d type %0d", k / 8, k % 8));
  foreach (err_log[i])
    check(!err_log[i].overflow && !err_log[i].hdr_valid, $sformatf(
          "record %0d (function %0d) has a header or overflow flag", i, err_log[i].func));
  check(internal_errors.exists(5 * 8 + CM_ERR_CORR_INT
        ) && internal_errors[5*8+CM_ERR_CORR_INT] == 1,
        "VF 5 double error not reported exactly once as a corrected internal error");
  check(internal_errors.exists(9 * 8 + CM_ERR_CORR_INT
        ) && internal_errors[9*8+CM_ERR_CORR_INT] == 1,
        "VF 9 double error not reported exactly once as a corrected internal error");
  $display("dr14: %0d error records", err_log.size());
endtask

// DR13: ERROR QUEUE OVERFLOW
task automatic test_dr13_errq();
  bad_row_e rows[4] = '{BAD_UNMAPPED, BAD_ACCESS_RULE, BAD_POISONED, BAD_BYTE_ENABLES};
  cm_err_exp expected[$];
  bit [31:0] value;
  bit pending[int];
  int overflow_keys[$];
  int records;
  int overflows;
  set_sideband(1, 8, 16'h0200, 16'h0004, 16'h0002);
  start_env();
  apply_reset(20);
  repeat (50) @(posedge clk);

  // Bad requests with the error port stalled
  err_hold = 1;
  for (int i = 0; i < 24; i++) guest[$urandom_range(3)].bad_request(rows[$urandom_range(3)]);
  wait_idle(20000);
  repeat (100) @(posedge clk);
  check(err_log.size() == 0, "error record taken while err_ready was low");
  check(vif.err_valid, "no error record offered while the port is stalled");
  expected = ctrl.err_pending;
  check(expected.size() == 24, $sformatf("%0d errors from 24 bad requests", expected.size()));
  for (int i = CM_ERRQ_DEPTH; i < expected.size(); i++)
    pending[expected[i].func*8+expected[i].err_type] = 1;
  foreach (pending[k]) overflow_keys.push_back(k);
  overflow_keys.sort();

  // Release the port
  err_hold = 0;
  repeat (300) @(posedge clk);
  records = CM_ERRQ_DEPTH + overflow_keys.size();
  check(err_log.size() == records, $sformatf(
        "%0d records after release, expected %0d", err_log.size(), records));
  for (int i = 0; i < err_log.size() && i < records; i++) begin
    bit ok;
    if (i < CM_ERRQ_DEPTH) begin
      ok = !err_log[i].overflow && err_log[i].hdr_valid && err_log[i].hdr == expected[i].hdr &&
          err_log[i].func == expected[i].func && err_log[i].kind == expected[i].err_type;
      check(ok, $sformatf(
            "record %0d: function %0d type %0d, expected %s",
            i,
            err_log[i].func,
            err_log[i].kind,
            expected[i].req.describe()
            ));
    end else begin
      int k = overflow_keys[i-CM_ERRQ_DEPTH];
      ok = err_log[i].overflow && !err_log[i].hdr_valid && err_log[i].func == k / 8 &&
          err_log[i].kind == k % 8;
      check(ok, $sformatf(
            "record %0d: function %0d type %0d, expected overflow %0d/%0d",
            i,
            err_log[i].func,
            err_log[i].kind,
            k / 8,
            k % 8
            ));
    end
  end
  $display("dr13: 24 errors, %0d records (%0d overflow) delivered in %0d cycles after release",
           err_log.size(), overflow_keys.size(),
           err_log.size() > 0 ? err_log[$].cycle - err_log[0].cycle + 1 : 0);

  // The queue works normally afterwards
  guest[2].bad_request(BAD_UNMAPPED);
  guest[1].bad_request(BAD_POISONED);
  wait_idle(4000);
  repeat (100) @(posedge clk);
  check(err_log.size() == records + 2, $sformatf("%0d records in all", err_log.size()));

  // Random stalls during a second burst, checked by the shared controller
  fork
    begin
      repeat (3000) begin
        @(posedge clk);
        err_hold = $urandom_range(99) < 95;
      end
      err_hold = 0;
    end
    for (int i = 0; i < 30; i++) begin
      guest[$urandom_range(7)].bad_request(rows[$urandom_range(3)]);
      repeat ($urandom_range(20)) @(posedge clk);
    end
  join
  wait_idle(4000);
  repeat (200) @(posedge clk);
  overflows = 0;
  foreach (err_log[i]) overflows += err_log[i].overflow;
  read_reg(0, CM_GLB_ERR_OVF, value);
  check(value == overflows, $sformatf("GLB_ERR_OVF %0d, %0d overflow records seen", value, overflows
        ));
  read_reg(0, CM_GLB_ERR_SENT, value);
  check(value == err_log.size(), $sformatf(
        "GLB_ERR_SENT %0d, %0d records seen", value, err_log.size()));
  $display("dr13: %0d records in all, %0d of them overflow records", err_log.size(), overflows);
endtask

// FLR HELPERS
task automatic drain_into(int f, int cycles);
  keep_active(f, 400, vif.cycle + cycles);
  repeat (CM_ACTIVE_CYCLES + 100) @(posedge clk);
endtask

task automatic held_reads(int f, int count, bit own, ref cm_req reads[$]);
  cm_req r;
  for (int i = 0; i < count; i++) begin
    window_read(f, 16, r);
    reads.push_back(r);
    watch(r);
  end
  if (own) foreach (reads[i]) if (reads[i].func == f) take_over(reads[i]);
endtask

// Every read must have completed empty with the reset flag before flr_done
task automatic check_reset_reads(cm_req reads[$], longint start, longint done_cycle_limit,
                                 string what);
  longint worst = 0;
  foreach (reads[i]) begin
    longint at = done_cycle(reads[i]);
    bit [31:0] header = reads[i].header_dw | reads[i].first_dw;
    check(reads[i].done && at <= done_cycle_limit, $sformatf(
          "%s: read %0d of function %0d completed at %0d, after %0d",
          what,
          i,
          reads[i].func,
          at,
          done_cycle_limit
          ));
    check(reset_flagged_empty(header), $sformatf(
          "%s: read %0d of function %0d header %h, expected the reset flag",
          what,
          i,
          reads[i].func,
          header
          ));
    if (at > worst) worst = at;
  end
  $display(
      "%s: %0d held reads completed with the reset flag, the last %0d cycles after the reset began",
      what, reads.size(), worst - start);
endtask

task automatic check_level(int f, int expected, string what);
  bit [31:0] value;
  read_reg(f, CM_FN_LEVEL, value);
  check(value == expected, $sformatf(
        "%s: FN_LEVEL of function %0d is %0d, expected %0d", what, f, value, expected));
endtask

task automatic send_during_reset(int f);
  cm_req r;
  guest[f].reg_read(CM_FN_ID, 1, r);
  guest[f].window_read(4, r);
  guest[f].reg_write(CM_RING_THRESH, 32'h5);
endtask

// FLR OF A VF
task automatic test_flr();
  cm_req r;
  cm_req first_after;
  longint duration;
  cm_req flr_reads[$];
  cm_req other_reads[$];
  bit [31:0] value;
  longint latency;
  longint start;
  set_sideband(1, 3, 16'h0300, 16'h0008, 16'h0002);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // VF 3 reads once so that its counters hold something for the FLR to clear
  window_read(3, 2, r);
  wait_done(r, 4000);

  // VF 3 and VF 2 wait on the next refill
  set_sources(SRC_ALL, 0);
  drain_into(1, 2400);
  zeroize(32'd3, 3, 0, duration, first_after);
  read_reg(3, CM_FN_READS, value);
  check(value == 1, $sformatf("VF 3 FN_READS %0d before its FLR", value));
  read_reg(3, CM_FN_WORDS, value);
  check(value == 1, $sformatf("VF 3 FN_WORDS %0d before its FLR", value));
  held_reads(3, 2, 1, flr_reads);
  held_reads(2, 2, 0, other_reads);
  repeat (100) @(posedge clk);
  read_reg(3, CM_FN_HELD, value);
  check(value == 2, $sformatf("VF 3 FN_HELD %0d before its FLR", value));
  read_reg(2, CM_FN_HELD, value);
  check(value == 2, $sformatf("VF 2 FN_HELD %0d before the FLR of VF 3", value));

  // VF 3 is reset as refill resumes; the shared model takes it as absent
  ref_model.num_vfs = 2;
  fork
    flr(3, latency);
    begin
      @(posedge clk);
      set_sources(SRC_ALL, 100);
      repeat (20) @(posedge clk);
      send_during_reset(3);
    end
  join
  check_reset_reads(flr_reads, flr_start_at[3], flr_done_at[3], "flr");
  $display("flr: VF 3 flr_done after %0d cycles", latency);
  wait_idle(4000);
  ref_model.num_vfs = 3;
  check_level(3, 0, "flr");
  read_reg(3, CM_FN_HELD, value);
  check(value == 0, $sformatf("VF 3 FN_HELD %0d after its FLR", value));
  read_reg(3, CM_FN_READS, value);
  check(value == 0, $sformatf("VF 3 FN_READS %0d after its FLR", value));
  read_reg(3, CM_FN_WORDS, value);
  check(value == 0, $sformatf("VF 3 FN_WORDS %0d after its FLR", value));
  foreach (other_reads[i]) begin
    wait_done(other_reads[i], 4000);
    check(other_reads[i].header_dw[7:0] > 0 && !other_reads[i].header_dw[CM_EH_RESET], $sformatf(
          "VF 2 read %0d: header %h, expected entropy", i, other_reads[i].header_dw));
    $display("flr: VF 2 read %0d waited %0d cycles for %0d bytes", i, done_cycle(other_reads[i]
             ) - other_reads[i].arrival, other_reads[i].header_dw[7:0]);
  end

  // Every source stuck, so no digest arrives during the reset
  for (int s = 0; s < CM_NSRC; s++) noise.source[s].stuck = s % 2;
  repeat (1500) @(posedge clk);
  read_reg(0, CM_SRC_STATE, value);
  check(value[7:0] == 8'hFF, $sformatf("SRC_STATE %h with every source stuck", value));
  drain_into(1, 1200);
  flr_reads.delete();
  held_reads(3, 2, 1, flr_reads);
  repeat (100) @(posedge clk);
  ref_model.num_vfs = 2;
  fork
    flr(3, latency);
    begin
      repeat (20) @(posedge clk);
      send_during_reset(3);
    end
  join
  check_reset_reads(flr_reads, flr_start_at[3], flr_done_at[3], "flr, sources failed");
  $display("flr: VF 3 flr_done after %0d cycles with every source failed", latency);
  wait_idle(4000);
  ref_model.num_vfs = 3;
  check_level(3, 0, "flr, sources failed");
endtask

// FLR OF THE PF AND VF ENABLE FALLING
task automatic fill_and_hold(ref cm_req reads[$]);
  bit [31:0] value;
  set_sources(SRC_ALL, 100);
  fork
    keep_active(0, 300, vif.cycle + 2000);
    keep_active(1, 300, vif.cycle + 2000);
    keep_active(2, 300, vif.cycle + 2000);
  join
  set_sources(SRC_ALL, 0);
  fork
    drain_into(1, 1600);
    drain_into(2, 1600);
  join
  for (int f = 1; f <= 2; f++) begin
    read_reg(f, CM_FN_LEVEL, value);
    check(value > 0, $sformatf("VF %0d holds nothing before the reset", f));
    $display("VF %0d holds %0d words", f, value);
  end
  reads.delete();
  held_reads(3, 2, 1, reads);
  held_reads(4, 2, 1, reads);
  repeat (100) @(posedge clk);
  foreach (reads[i])
    check(!reads[i].done, $sformatf("read %0d of VF %0d not held", i, reads[i].func));
endtask

task automatic test_flr_pf();
  cm_req reads[$];
  bit [31:0] value;
  longint latency;
  longint start;
  longint busy_cycles;
  bit saw_busy;
  set_sideband(1, 4, 16'h0400, 16'h0010, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // PF FLR
  write_reg(0, CM_POOL_CFG + 4 * 5, 32'h0305);
  fill_and_hold(reads);
  for (int f = 0; f <= 2; f++) begin
    read_reg(f, CM_FN_READS, value);
    check(value > 0, $sformatf("function %0d FN_READS %0d before the PF FLR", f, value));
  end
  ref_model.vf_enable = 0;
  fork
    flr(0, latency);
    begin
      repeat (20) @(posedge clk);
      send_during_reset(1);
      send_during_reset(2);
    end
  join
  check_reset_reads(reads, flr_start_at[0], flr_done_at[0], "flr_pf");
  $display("flr_pf: PF flr_done after %0d cycles", latency);
  wait_idle(4000);
  ref_model.vf_enable = 1;
  for (int f = 0; f <= 4; f++) check_level(f, 0, "flr_pf");
  for (int f = 0; f <= 2; f++) begin
    read_reg(f, CM_FN_READS, value);
    check(value == 0, $sformatf("function %0d FN_READS %0d after the PF FLR", f, value));
  end
  read_reg(0, CM_POOL_CFG + 4 * 5, value);
  $display("flr_pf: POOL_CFG(5) reads %h after the PF FLR, written 0305h before", value);
  read_reg(0, CM_SRC_STATE, value);
  $display("flr_pf: SRC_STATE %h after the PF FLR", value);

  // VF Enable falling
  fill_and_hold(reads);
  cut_pools(1, CM_NVF);
  vif.vf_enable <= 1'b0;
  ref_model.vf_enable = 0;
  for (int f = 1; f <= CM_NVF; f++) ref_model.flr_begin(f);
  @(posedge clk);
  start = vif.cycle;
  send_during_reset(1);
  saw_busy = 0;
  busy_cycles = -1;
  while (vif.cycle < start + 8000) begin
    read_reg(0, CM_GLB_VF, value);
    if (value[CM_GLB_VF_FLR_BUSY]) saw_busy = 1;
    else begin
      busy_cycles = vif.cycle - start;
      break;
    end
  end
  check(saw_busy, "GLB_VF never showed a VF reset running after VF Enable fell");
  check(busy_cycles >= 0 && busy_cycles <= 4000, $sformatf(
        "VF resets after VF Enable fell took %0d cycles", busy_cycles));
  check(value[CM_GLB_VF_ENABLE] == 0 && value[5:0] == 4, $sformatf("GLB_VF %h", value));
  check_reset_reads(reads, start, vif.cycle, "vf_enable");
  $display("flr_pf: VF resets done %0d cycles after VF Enable fell", busy_cycles);
  wait_idle(4000);
  vif.vf_enable <= 1'b1;
  ref_model.vf_enable = 1;
  for (int f = 1; f <= CM_NVF; f++) ref_model.flr_end(f);
  repeat (60) @(posedge clk);
  for (int f = 1; f <= 4; f++) check_level(f, 0, "vf_enable");
endtask

// DR12: POLLING DOES NOT KEEP A FUNCTION ACTIVE
task automatic sample_level(int f, longint stop_cycle, ref longint at[$], ref int level[$]);
  bit [31:0] value;
  while (vif.cycle < stop_cycle) begin
    read_reg(f, CM_FN_LEVEL, value);
    at.push_back(vif.cycle);
    level.push_back(value);
    repeat (50) @(posedge clk);
  end
endtask

task automatic poll_loop(int f, longint stop_cycle);
  cm_req r;
  while (vif.cycle < stop_cycle) begin
    window_read(f, 1, r);
    repeat ($urandom_range(30, 10)) @(posedge clk);
  end
endtask

task automatic test_dr12_poll();
  cm_req r;
  longint poll_at[$];
  longint keep_at[$];
  int poll_level[$];
  int keep_level[$];
  longint last_active;
  longint stop;
  int level_at_end_of_active;
  int level_settled;
  int settled_at;
  set_sideband(1, 4, 16'h0500, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // VF 1 reads all the time, VF 2 polls after one 2-DW read, VF 3 keeps active
  traffic_on = 1;
  guest[1].max_inflight = 2;
  fork
    read_loop(1, 8, 16, 20);
  join_none
  window_read(2, 2, r);
  wait_done(r, 4000);
  last_active = vif.cycle;
  $display("dr12: VF 2 2-DW read waited %0d cycles", vif.cycle - r.arrival);
  stop = vif.cycle + 12000;
  fork
    poll_loop(2, stop);
    keep_active(3, 300, stop);
    sample_level(2, stop, poll_at, poll_level);
    sample_level(3, stop, keep_at, keep_level);
  join
  traffic_on = 0;

  // Level of VF 2 once its active time and one refill are over
  level_at_end_of_active = -1;
  level_settled = poll_level[0];
  settled_at = 0;
  foreach (poll_at[i]) begin
    if (level_at_end_of_active < 0 && poll_at[i] >= last_active + CM_ACTIVE_CYCLES)
      level_at_end_of_active = poll_level[i];
    if (poll_level[i] != level_settled) begin
      level_settled = poll_level[i];
      settled_at = i;
    end
  end
  check(level_at_end_of_active >= 0, "VF 2 level never sampled after its active time");
  check(poll_level[$] <= level_at_end_of_active + CM_DIGEST_WORDS, $sformatf(
        "polling VF 2 rose from %0d to %0d words after its active time ended",
        level_at_end_of_active,
        poll_level[$]
        ));
  check(poll_at[settled_at] <= last_active + CM_ACTIVE_CYCLES + 700, $sformatf(
        "polling VF 2 level last rose %0d cycles after its last 2-DW read",
        poll_at[settled_at] - last_active
        ));
  check(keep_level[$] > keep_level[keep_level.size()/2], $sformatf(
        "VF 3 with 2-DW reads stopped filling: level %0d at mid-run, %0d at the end",
        keep_level[keep_level.size()/2],
        keep_level[$]
        ));
  $display(
      "dr12: polling VF 2 level %0d at the end of its active time, %0d final, last rise %0d cycles after its last 2-DW read completed",
      level_at_end_of_active, poll_level[$], poll_at[settled_at] - last_active);
  $display("dr12: VF 3 with 2-DW reads every 300 cycles: level %0d at mid-run, %0d at the end",
           keep_level[keep_level.size()/2], keep_level[$]);
endtask

// DR3: FAILURE ON A WINDOW'S LAST SAMPLE
task automatic check_source_counts(int s, int fails, int quars, int qdrops, string what);
  bit [31:0] value;
  read_reg(0, CM_SRC_STATS + 16 * s + CM_SRC_FAILS, value);
  check(value == fails, $sformatf("%s: SRC_FAILS(%0d) %0d, expected %0d", what, s, value, fails));
  read_reg(0, CM_SRC_STATS + 16 * s + CM_SRC_QUARS, value);
  check(value == quars, $sformatf("%s: SRC_QUARS(%0d) %0d, expected %0d", what, s, value, quars));
  read_reg(0, CM_CND_QDROPS, value);
  check(value == qdrops, $sformatf("%s: CND_QDROPS %0d, expected %0d", what, value, qdrops));
endtask

task automatic test_dr3_last_sample();
  bit [31:0] value;
  int index;
  longint requalify;
  set_sideband(1, 2, 16'h0600, 16'h0001, 16'h0001);
  set_sources(4'b1110, 0);
  start_env();
  apply_reset(20);

  // Functions active
  traffic_on = 1;
  guest[1].max_inflight = 2;
  fork
    read_loop(1, 8, 16, 30);
  join_none
  wait_healthy(4'b0001, 20000);
  index = noise.source[0].samples / CM_WINDOW_SAMPLES + 2;
  fail_last_sample(0, index);
  repeat (100) @(posedge clk);
  read_reg(0, CM_SRC_STATE, value);
  check(src_state(value, 0) == CM_SRC_DEGRADED, $sformatf(
        "SRC_STATE %h after a failure on a window's last sample", value));
  requalify = noise.source[0].samples;
  wait_healthy(4'b0001, 20000);
  expect_line($sformatf("AFTER %0d 0 %0d 2", noise.epoch, requalify));
  repeat (3500) @(posedge clk);
  traffic_on = 0;
  wait_idle(6000);
  check_source_counts(0, 1, 1, 1, "dr3 active");

  // Pools idle, so the digest waits in the conditioner; recover before release
  apply_reset(20);
  wait_healthy(4'b0001, 20000);
  index = noise.source[0].samples / CM_WINDOW_SAMPLES + 1;
  expect_line($sformatf("DELIVERED %0d 0 %0d", noise.epoch, index - 1));
  fail_last_sample(0, index);
  repeat (100) @(posedge clk);
  write_reg(0, CM_SRC_CTRL, 32'h1);
  read_reg(0, CM_SRC_STATE, value);
  check(src_state(value, 0) == CM_SRC_STARTUP, $sformatf("SRC_STATE %h after recover", value));
  requalify = noise.source[0].samples;
  repeat (500) @(posedge clk);
  check_source_counts(0, 1, 1, 1, "dr3 idle");
  read_reg(0, CM_CND_DIGESTS, value);
  $display("dr3: %0d digests handed to the pools before any function read", value);
  traffic_on = 1;
  fork
    read_loop(1, 8, 16, 30);
  join_none
  wait_healthy(4'b0001, 20000);
  expect_line($sformatf("AFTER %0d 0 %0d 2", noise.epoch, requalify));
  repeat (4000) @(posedge clk);
  traffic_on = 0;
  wait_idle(6000);
  check_source_counts(0, 1, 1, 1, "dr3 idle, after reads");
endtask

// HEALTH FAILURES ON THREE SOURCES
task automatic keep_reads(int f, longint stop_cycle, ref cm_req reads[$]);
  cm_req r;
  while (vif.cycle < stop_cycle) begin
    window_read(f, $urandom_range(16, 4), r);
    reads.push_back(r);
    repeat ($urandom_range(30)) @(posedge clk);
  end
endtask

task automatic test_health();
  cm_req reads[$];
  bit [31:0] value;
  longint start;
  longint stop;
  longint fault_at[CM_NSRC];
  longint left_at[CM_NSRC];
  longint failed_at[CM_NSRC];
  longint back_at[CM_NSRC];
  bit [3:0] seen[CM_NSRC];
  int final_state[CM_NSRC];
  longint delay[CM_NSRC];
  int bad_headers;
  set_sideband(1, 2, 16'h0700, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);
  guest[1].max_inflight = 2;
  guest[2].max_inflight = 2;
  write_reg(0, CM_SRC_EVENT, 32'hF);
  read_reg(0, CM_SRC_EVENT, value);
  check(value[3:0] == 0, $sformatf("SRC_EVENT %h after clearing", value));

  // Source 1 stuck, one repetition burst on source 2, source 3 biased
  start = vif.cycle;
  stop  = start + 14000;
  foreach (left_at[s]) begin
    left_at[s] = 0;
    failed_at[s] = 0;
    back_at[s] = 0;
    seen[s] = 0;
  end
  fork
    keep_reads(1, stop, reads);
    keep_reads(2, stop, reads);
    begin
      repeat (300) @(posedge clk);
      @(negedge clk);
      fault_at[1] = vif.cycle;
      noise.source[1].stuck = 1;
    end
    begin
      repeat (500) @(posedge clk);
      @(negedge clk);
      fault_at[2] = vif.cycle;
      noise.source[2].stuck = !noise.source[2].window[CM_WINDOW_SAMPLES-noise.source[2].fill];
      repeat (70) @(negedge clk);
      noise.source[2].stuck = -1;
    end
    begin
      repeat (700) @(posedge clk);
      wait_window_start(3);
      fault_at[3] = vif.cycle;
      noise.source[3].one_permille = 860;

      // The adaptive-proportion test counts matches of a window's first sample, so
      // that sample is made a one to be sure the first biased window fails
      noise.source[3].stuck = 1;
      @(negedge clk);
      noise.source[3].stuck = -1;
    end
    while (vif.cycle < stop) begin
      read_reg(0, CM_SRC_STATE, value);
      for (int s = 0; s < CM_NSRC; s++) begin
        int state = src_state(value, s);
        seen[s][state] = 1;
        if (state != CM_SRC_HEALTHY && left_at[s] == 0) left_at[s] = vif.cycle;
        if (state == CM_SRC_FAILED && failed_at[s] == 0) failed_at[s] = vif.cycle;
        if (state == CM_SRC_HEALTHY && left_at[s] != 0 && back_at[s] == 0) back_at[s] = vif.cycle;
      end
      repeat (50) @(posedge clk);
    end
  join

  // Detection and states
  foreach (final_state[s]) begin
    final_state[s] = src_state(value, s);
    delay[s] = left_at[s] - fault_at[s];
  end
  check(seen[0] == 4'b0010, $sformatf("healthy source 0 seen in states %b", seen[0]));
  check(left_at[1] != 0 && delay[1] <= 300 && final_state[1] == CM_SRC_FAILED, $sformatf(
        "stuck source 1: left HEALTHY after %0d cycles, now %0d", delay[1], final_state[1]));
  check(
      left_at[2] != 0 && delay[2] <= 300 && seen[2] == 4'b0110 && final_state[2] == CM_SRC_HEALTHY,
      $sformatf(
      "burst on source 2: states %b, left HEALTHY after %0d cycles, now %0d",
      seen[2],
      delay[2],
      final_state[2]
      ));
  check(left_at[3] != 0 && delay[3] <= CM_WINDOW_SAMPLES + 300 && final_state[3] == CM_SRC_FAILED,
        $sformatf(
        "biased source 3: left HEALTHY after %0d cycles, now %0d", delay[3], final_state[3]));
  for (int s = 1; s < CM_NSRC; s++) begin
    $display("health: source %0d left HEALTHY %0d cycles after its fault", s, delay[s]);
    $display("health: source %0d FAILED after %0d, HEALTHY again after %0d, states seen %b", s,
             failed_at[s] ? failed_at[s] - fault_at[s] : -1,
             back_at[s] ? back_at[s] - fault_at[s] : -1, seen[s]);
  end

  // Counters and events
  read_reg(0, CM_SRC_EVENT, value);
  check(value[3:0] == 4'b1110, $sformatf("SRC_EVENT %h", value));
  for (int s = 0; s < CM_NSRC; s++) begin
    read_reg(0, CM_SRC_STATS + 16 * s + CM_SRC_QUARS, value);
    check((s == 0) == (value == 0), $sformatf("SRC_QUARS(%0d) %0d", s, value));
    $display("health: source %0d quarantined %0d windows", s, value);
  end

  // Payload headers built after a state was seen carry it
  wait_idle(6000);
  bad_headers = 0;
  foreach (reads[i]) begin
    bit [7:0] states = reads[i].header_dw[15:8];
    if (reads[i].len == 1 || !reads[i].done) continue;
    if (states[1:0] != CM_SRC_HEALTHY) bad_headers++;
    if (failed_at[1] != 0 && reads[i].arrival > failed_at[1] && states[3:2] != CM_SRC_FAILED)
      bad_headers++;
    if (failed_at[3] != 0 && reads[i].arrival > failed_at[3] && states[7:6] != CM_SRC_FAILED)
      bad_headers++;
    if (back_at[2] != 0 && reads[i].arrival > back_at[2] && states[5:4] != CM_SRC_HEALTHY)
      bad_headers++;
  end
  check(bad_headers == 0, $sformatf("%0d payload headers disagree with SRC_STATE", bad_headers));
  $display("health: %0d window reads, header source states checked", reads.size());
endtask

// PF ZEROIZE
longint zeroize_busy_at;  // arrival of the last poll that found the sweep running

// Polls the busy bit with an access of function f queued right behind each poll,
// so the access after the first clear poll is the first one after the sweep
task automatic zeroize(bit [31:0] command, int f, bit window, output longint duration,
                       output cm_req first_after);
  cm_req poll;
  cm_req next;
  longint start;
  bit saw_busy = 0;
  bit busy = 1;
  if (command[CM_POOL_ZERO_ALL]) cut_pools(0, CM_NVF);
  else cut_pools(command[5:0], command[5:0]);
  write_reg(0, CM_POOL_ZERO, command | (32'h1 << CM_POOL_ZERO_GO));
  start = vif.cycle;
  while (busy && vif.cycle < start + 20000) begin
    guest[0].reg_read(CM_POOL_ZERO, 1, poll);
    if (window) guest[f].window_read(16, next);
    else guest[f].reg_read(CM_FN_LEVEL, 1, next);
    take_over(poll);
    if (!window) take_over(next);
    wait_done(poll, 4000);
    busy = poll.first_dw[CM_POOL_ZERO_BUSY];
    if (busy) begin
      saw_busy = 1;
      zeroize_busy_at = poll.arrival;
    end
    check(poll.first_dw[CM_POOL_ZERO_GO] == 0, $sformatf("POOL_ZERO reads %h", poll.first_dw));
  end
  duration = vif.cycle - start;
  first_after = next;
  check(saw_busy, $sformatf("POOL_ZERO %h never showed busy", command));
  check(!busy, $sformatf("zeroize %h still busy after %0d cycles", command, duration));
  wait_done(next, 4000);
  $display("zeroize %h: busy clear after %0d cycles", command, duration);
endtask

task automatic fill_pools(int first, int last, int cycles);
  for (int f = first; f <= last; f++) begin
    fork
      automatic int g = f;
      keep_active(g, 300, vif.cycle + cycles);
    join_none
  end
  repeat (cycles + CM_ACTIVE_CYCLES + 300) @(posedge clk);
endtask

task automatic test_zeroize();
  bit [31:0] level;
  cm_req first_after;
  cm_req held[$];
  bit [31:0] value;
  longint duration;
  set_sideband(1, 4, 16'h0800, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // Alone
  fill_pools(1, 3, 2000);
  for (int f = 1; f <= 3; f++) begin
    read_reg(f, CM_FN_LEVEL, value);
    check(value > 0, $sformatf("VF %0d holds nothing before the zeroize", f));
  end
  zeroize(32'h1 << CM_POOL_ZERO_ALL, 1, 0, duration, first_after);
  check(first_after.first_dw == 0, $sformatf(
        "VF 1 FN_LEVEL %0d in the first access after zeroize", first_after.first_dw));
  for (int f = 0; f <= 4; f++) check_level(f, 0, "zeroize alone");

  // A second command during a sweep adds its pool, and a third pool is untouched
  fill_pools(1, 3, 2000);
  read_reg(3, CM_FN_LEVEL, level);
  check(level > 0, "VF 3 holds nothing before the zeroize");
  cut_pools(1, 1);
  write_reg(0, CM_POOL_ZERO, (32'h1 << CM_POOL_ZERO_GO) | 32'd1);
  zeroize(32'd2, 2, 0, duration, first_after);
  check(first_after.first_dw == 0, $sformatf(
        "VF 2 FN_LEVEL %0d in the first access after zeroize", first_after.first_dw));
  check_level(1, 0, "zeroize added during a sweep");
  check_level(3, level, "zeroize of other pools");

  // Mid-traffic, one pool and then all
  traffic_on = 1;
  for (int f = 1; f <= 3; f++) begin
    guest[f].max_inflight = 2;
    fork
      automatic int g = f;
      read_loop(g, 2, 16, 40);
    join_none
  end
  repeat (3000) @(posedge clk);
  zeroize(32'd2, 2, 1, duration, first_after);
  check(!first_after.header_dw[CM_EH_RESET], "window read after zeroize has the reset flag");
  repeat (2000 + $urandom_range(300)) @(posedge clk);
  zeroize(32'h1 << CM_POOL_ZERO_ALL, 3, 1, duration, first_after);
  check(!first_after.header_dw[CM_EH_RESET], "window read after zeroize has the reset flag");
  repeat (3000) @(posedge clk);
  traffic_on = 0;
  wait_idle(6000);

  // Held reads on a zeroized pool wait for their deadline
  set_sources(SRC_ALL, 0);
  fill_pools(1, 1, 1500);
  zeroize(32'h1 << CM_POOL_ZERO_ALL, 1, 0, duration, first_after);
  held_reads(3, 2, 0, held);
  repeat (100) @(posedge clk);
  zeroize(32'd3, 1, 0, duration, first_after);
  foreach (held[i]) check(!held[i].done, $sformatf("held read %0d of VF 3 ended by zeroize", i));
  foreach (held[i]) begin
    wait_done(held[i], 4000);
    check(held[i].header_dw[CM_EH_EXPIRED] && held[i].header_dw[7:0] == 0, $sformatf(
          "held read %0d of VF 3 on a zeroized pool: header %h, expected expired",
          i,
          held[i].header_dw
          ));
    $display("zeroize: VF 3 held read %0d completed %0d cycles after arrival", i, done_cycle(
             held[i]) - held[i].arrival);
  end

  // Or until refill resumes
  // Sources resume with the command so that refill is ready before the deadlines
  held.delete();
  held_reads(3, 2, 0, held);
  repeat (100) @(posedge clk);
  set_sources(SRC_ALL, 100);
  zeroize(32'd3, 1, 0, duration, first_after);
  foreach (held[i]) begin
    wait_done(held[i], 4000);
    check(done_cycle(held[i]) > zeroize_busy_at, $sformatf(
          "held read %0d of VF 3 completed at %0d during the sweep", i, done_cycle(held[i])));
    check(held[i].header_dw[7:0] > 0 && !held[i].header_dw[CM_EH_EXPIRED], $sformatf(
          "held read %0d of VF 3 after refill resumed: header %h", i, held[i].header_dw));
    $display("zeroize: VF 3 held read %0d completed %0d cycles after arrival with %0d bytes", i,
             done_cycle(held[i]) - held[i].arrival, held[i].header_dw[7:0]);
  end
endtask

// PF SOURCE RECOVER
task automatic recover(int s, output longint requalify);
  bit [31:0] value;
  bit [31:0] samples_before;
  longint start;
  read_reg(0, CM_SRC_STATS + 16 * s + CM_SRC_SAMPLES, samples_before);
  write_reg(0, CM_SRC_CTRL, 32'h1 << s);
  start = vif.cycle;
  expect_line($sformatf("AFTER %0d %0d %0d 2", noise.epoch, s, noise.source[s].samples));
  read_reg(0, CM_SRC_STATE, value);
  for (int k = 0; k < CM_NSRC; k++)
    check(src_state(value, k) == (k == s ? CM_SRC_STARTUP : CM_SRC_HEALTHY), $sformatf(
          "SRC_STATE %h in the first access after recovering source %0d", value, s));
  read_reg(0, CM_SRC_CTRL, value);
  check(value == 0, $sformatf("SRC_CTRL reads %h", value));
  wait_healthy(4'b0001 << s, 20000);
  requalify = vif.cycle - start;
  read_reg(0, CM_SRC_STATS + 16 * s + CM_SRC_SAMPLES, value);
  check(value >= samples_before + CM_STARTUP_SAMPLES, $sformatf(
        "SRC_SAMPLES(%0d) %0d before recover, %0d after requalifying", s, samples_before, value));
  $display("recover: source %0d healthy again %0d cycles after recover", s, requalify);
endtask

task automatic test_recover_reset();
  cm_req  r;
  longint requalify;
  set_sideband(1, 2, 16'h0900, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // Alone
  recover(2, requalify);
  check(requalify <= CM_STARTUP_SAMPLES + 400, $sformatf("requalified in %0d", requalify));

  // Mid-traffic
  traffic_on = 1;
  for (int f = 1; f <= 2; f++) begin
    guest[f].max_inflight = 2;
    fork
      automatic int g = f;
      read_loop(g, 2, 16, 30);
    join_none
  end
  repeat (2500) @(posedge clk);
  recover(1, requalify);
  check(requalify <= CM_STARTUP_SAMPLES + 400, $sformatf("requalified in %0d", requalify));
  repeat (5000) @(posedge clk);
  traffic_on = 0;
endtask

// TLP PREFIX AMONG HELD READS
task automatic test_prefix_held();
  cm_req held[$];
  cm_req pre[$];
  cm_req r;
  bit [31:0] value;
  int filled;
  set_sideband(1, 8, 16'h0500, 16'h0002, 16'h0002);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // VFs 2 to 5 wait on empty pools, and VF 3 sends a prefixed window read
  // between its own held reads
  set_sources(SRC_ALL, 0);
  drain_into(1, 2400);
  held_reads(2, 2, 0, held);
  held_reads(3, 1, 0, held);
  r = guest[3].make(REQ_MRD, CM_REGION_WINDOW + 16'h0100, 8, "prefixed window read");
  r.prefixes = 3;
  guest[3].send(r);
  watch(r);
  held_reads(3, 1, 0, held);
  held_reads(4, 2, 0, held);
  held_reads(5, 2, 0, held);

  // The prefixed read is answered at once with Cpl UR, which the shared model
  // checks against the requester ID and tag of its header beat
  wait_done(r, 400);
  check(done_cycle(r) - r.arrival < 100, $sformatf(
        "prefixed read answered %0d cycles after arrival", done_cycle(r) - r.arrival));
  repeat (100) @(posedge clk);
  foreach (held[i])
    check(!held[i].done, $sformatf("read %0d of VF %0d not held", i, held[i].func));
  read_reg(3, CM_FN_HELD, value);
  check(value == 2, $sformatf("VF 3 FN_HELD %0d, expected its 2 held reads", value));

  // One unsupported-request record with the header beat, and no other
  foreach (err_log[i]) if (err_log[i].hdr == r.header()) pre.push_back(r);
  check(pre.size() == 1, $sformatf("%0d records of the prefixed read", pre.size()));
  check(err_log.size() == 1, $sformatf("%0d error records, expected 1", err_log.size()));
  if (err_log.size() == 1)
    check(err_log[0].kind == CM_ERR_UR && err_log[0].func == 3 && err_log[0].hdr_valid &&
              !err_log[0].overflow, $sformatf(
          "record: function %0d type %0d hdr_valid %0d overflow %0d", err_log[0].func,
          err_log[0].kind, err_log[0].hdr_valid, err_log[0].overflow));
  check(ctrl.err_pending.size() == 0, $sformatf(
        "%0d expected error records not seen", ctrl.err_pending.size()));

  // The held reads complete normally once the sources run again
  set_sources(SRC_ALL, 100);
  foreach (held[i]) begin
    wait_done(held[i], 4000);
    check(!held[i].header_dw[CM_EH_RESET] && !held[i].header_dw[CM_EH_BUSY], $sformatf(
          "held read %0d of VF %0d: header %h", i, held[i].func, held[i].header_dw));
  end
  read_reg(3, CM_FN_READS, value);
  check(value == 2, $sformatf("VF 3 FN_READS %0d, expected 2", value));
  foreach (held[i]) if (held[i].header_dw[7:0] != 0) filled++;
  check(err_log.size() == 1, $sformatf("%0d error records at the end, expected 1", err_log.size()));
  $display("prefix_held: prefixed read answered after %0d cycles, %0d of %0d held reads with entropy",
           done_cycle(r) - r.arrival, filled, held.size());
endtask

// SPLIT 2-DW WRITES
// Sends a 2-DW write with one DW unmapped, which is answered only with an
// unsupported-request record of function f
task automatic split_write(int f, bit [15:0] off, bit [31:0] data0, bit [3:0] fbe,
                           bit [31:0] data1, bit [3:0] lbe);
  int records = err_log.size();
  guest[f].reg_write(off, data0, fbe, 2, data1, lbe);
  while (ctrl.p_queue.size() > 0) @(posedge clk);
  repeat (60) @(posedge clk);
  check(err_log.size() == records + 1, $sformatf(
        "function %0d write at %h: %0d error records, expected 1", f, off, err_log.size() - records
        ));
  if (err_log.size() == records + 1)
    check(err_log[$].func == f && err_log[$].kind == CM_ERR_UR, $sformatf(
          "function %0d write at %h: record of function %0d type %0d", f, off, err_log[$].func,
          err_log[$].kind));
endtask

// Reads back through the shared model, which also checks the value
task automatic split_expect(int f, bit [15:0] off, int len, bit [31:0] expected, string what);
  cm_req r;
  guest[f].reg_read(off, len, r);
  wait_done(r, 4000);
  check(r.first_dw == expected, $sformatf(
        "%s: function %0d DW %h reads %h, expected %h", what, f, off, r.first_dw, expected));
endtask

task automatic test_split_write();
  int vf = 3;
  cm_req r;
  set_sideband(1, 4, 16'h0600, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  repeat (100) @(posedge clk);

  // PF, first DW unmapped. Only byte 0 of POOL_CFG 0 is enabled, so the cap
  // keeps its reset value.
  split_write(0, CM_POOL_CFG - 4, 32'h1234_5678, 4'b1111, 32'hFFFF_2003, 4'b0001);
  split_expect(0, CM_POOL_CFG, 2, 32'h0000_4003, "PF unmapped, POOL_CFG 0");
  split_write(0, CM_HRT_CFG - 4, 32'h0000_0006, 4'b1111, 32'h0000_0005, 4'b1111);
  split_expect(0, CM_HRT_CFG, 1, 32'h0000_0005, "PF unmapped, HRT_CFG 0");

  // PF, second DW unmapped, with a hole in the byte enables of the first
  split_write(0, CM_POOL_CFG + 4 * CM_NVF, 32'h0000_0C07, 4'b0010, 32'h0000_0001, 4'b1111);
  split_expect(0, CM_POOL_CFG + 4 * CM_NVF, 1, 32'h0000_0C08, "PF POOL_CFG 32, unmapped");
  split_write(0, CM_HRT_CFG + 4 * CM_NVF, 32'h0000_0007, 4'b1111, 32'h0000_0003, 4'b1111);
  split_expect(0, CM_HRT_CFG + 4 * CM_NVF, 1, 32'h0000_0007, "PF HRT_CFG 32, unmapped");
  split_expect(0, CM_POOL_CFG + 4, 1, 32'h0000_4008, "PF POOL_CFG 1 untouched");
  split_expect(0, CM_HRT_CFG + 4, 1, CM_HRT_LIMIT_DEF, "PF HRT_CFG 1 untouched");

  // VF, first DW unmapped, three bytes of RING_BASE_LO enabled
  split_write(vf, CM_RING_BASE_LO - 4, 32'hDEAD_BEEF, 4'b1111, 32'hA5B6_C7FF, 4'b0111);
  split_expect(vf, CM_RING_BASE_LO, 2, 32'h00B6_C7C0, "VF unmapped, RING_BASE_LO");
  split_expect(vf, CM_RING_BASE_HI, 1, 32'h0000_0000, "VF RING_BASE_HI untouched");
  split_expect(vf - 1, CM_RING_BASE_LO, 1, 32'h0000_0000, "other VF RING_BASE_LO untouched");

  // VF, second DW unmapped, vector 1 control of the MSI-X table
  split_write(vf, CM_REGION_MSIX + CM_MSIX_ENTRY_BYTES + CM_MSIX_CTRL, 32'hFFFF_FFFE, 4'b1111,
              32'hFFFF_FFFF, 4'b1111);
  split_expect(vf, CM_REGION_MSIX + CM_MSIX_ENTRY_BYTES + CM_MSIX_CTRL, 1, 32'h0000_0000,
               "VF vector 1 control, unmapped");
  split_expect(vf, CM_REGION_MSIX + CM_MSIX_CTRL, 1, 32'h0000_0001, "VF vector 0 control untouched"
               );

  // Reads across the same boundaries are unmapped as a whole
  guest[0].reg_read(CM_POOL_CFG - 4, 2, r);
  wait_done(r, 4000);
  guest[vf].reg_read(CM_RING_BASE_LO - 4, 2, r);
  wait_done(r, 4000);
  repeat (60) @(posedge clk);
  check(ctrl.err_pending.size() == 0, $sformatf(
        "%0d expected error records not seen", ctrl.err_pending.size()));
  $display("split_write: %0d error records", err_log.size());
endtask

// PF ZEROIZE MEETING READS THAT TAKE WORDS
int meet_counts[string];  // outcome letter -> reads

// Fills f's pool to at least words with the sources on, then silences them and
// keeps f active until no digest is left in the conditioner or the pool
// manager. Until the sources resume, a delivered word can only be one that was
// in the pool when the zeroize was written.
task automatic settle_pool(int f, int words);
  cm_req r;
  bit [31:0] level = 0;
  bit [31:0] digests;
  bit [31:0] digests_before;
  longint start = vif.cycle;
  longint silent_at;

  // Fill
  set_sources(SRC_ALL, 100);
  while (level[9:0] < words + 8 && vif.cycle < start + 8000) begin
    window_read(f, 2, r);
    wait_done(r, 2000);
    repeat (200) @(posedge clk);
    read_reg(f, CM_FN_LEVEL, level);
  end

  // Drain the conditioner
  set_sources(SRC_ALL, 0);
  silent_at = vif.cycle;
  read_reg(0, CM_CND_DIGESTS, digests);
  do begin
    digests_before = digests;
    window_read(f, 2, r);
    wait_done(r, 2000);
    repeat (300) @(posedge clk);
    read_reg(0, CM_CND_DIGESTS, digests);
  end while (digests != digests_before && vif.cycle < start + 16000);
  check(digests == digests_before, $sformatf(
        "function %0d: digests still arriving %0d cycles after the sources stopped", f,
        vif.cycle - silent_at));
  read_reg(f, CM_FN_LEVEL, level);
  check(level[9:0] >= words, $sformatf(
        "function %0d holds %0d words before the zeroize, wanted %0d", f, level[9:0], words));
endtask

// One read of len DW against one POOL_ZERO go, the read sent delay cycles after
// the write (before it when negative). Returns B (words taken before the
// zeroize), R (reset flag), A (served after the sources resumed), X (expired
// empty) or ? (anything else).
task automatic meet_zeroize(int f, bit all, int len, int delay, output string outcome,
                            output longint offset);
  cm_req write;
  cm_req r;
  cm_req poll;
  bit [31:0] h;
  int bytes;
  longint start;
  longint resume;
  longint done_at;
  bit busy = 1;
  bit saw_busy = 0;
  string what;

  settle_pool(f, len - 1);
  write = guest[0].make(REQ_MWR, CM_POOL_ZERO, 1, "zeroize go");
  write.data[0] = (all ? 32'h1 << CM_POOL_ZERO_ALL : 32'(f)) | (32'h1 << CM_POOL_ZERO_GO);
  if (all) cut_pools(0, CM_NVF);
  else cut_pools(f, f);

  // Send
  if (delay < 0) begin
    window_read(f, len, r);
    repeat (-delay) @(posedge clk);
    guest[0].send(write);
  end else begin
    guest[0].send(write);
    repeat (delay) @(posedge clk);
    window_read(f, len, r);
  end
  watch(r);
  start = vif.cycle;
  while ((write.arrival == 0 || r.arrival == 0) && vif.cycle < start + 2000) @(posedge clk);
  offset = r.arrival - write.arrival;
  what = $sformatf("function %0d, %0d-DW read %0d cycles %s the %s zeroize", f, len,
                   offset < 0 ? -offset : offset, offset < 0 ? "before" : "after",
                   all ? "all-pool" : "one-pool");

  // Sweep
  start = vif.cycle;
  while (busy && vif.cycle < start + 20000) begin
    guest[0].reg_read(CM_POOL_ZERO, 1, poll);
    take_over(poll);
    wait_done(poll, 4000);
    busy = poll.first_dw[CM_POOL_ZERO_BUSY];
    saw_busy |= busy;
  end
  check(saw_busy && !busy, $sformatf("%s: POOL_ZERO busy seen %0d, clear %0d", what, saw_busy,
                                     !busy));
  set_sources(SRC_ALL, 100);
  resume = vif.cycle;
  wait_done(r, 4000);

  // Judge
  h = r.header_dw;
  bytes = h[7:0];
  done_at = done_cycle(r);
  if (h[CM_EH_RESET]) outcome = "R";
  else if (h[CM_EH_BUSY]) outcome = "?";
  else if (bytes > 0 && done_at < resume) outcome = "B";
  else if (bytes > 0) outcome = "A";
  else if (h[CM_EH_EXPIRED]) outcome = "X";
  else outcome = "?";
  meet_counts[outcome]++;

  check(outcome != "?", $sformatf("%s: header %h", what, h));
  check(!h[CM_EH_RESET] || (bytes == 0 && !h[CM_EH_BUSY]), $sformatf(
        "%s: reset completion with header %h", what, h));

  // A read ahead of the write found words, so it either took them at once or
  // was refused. Register accesses take effect in RX order, so a read behind
  // the write must not get the words the zeroize destroys.
  if (offset < 0)
    check(outcome == "B" || outcome == "R", $sformatf(
          "%s: header %h, done %0d cycles after arrival, expected words at once or the reset flag",
          what, h, done_at - r.arrival));
  else
    check(outcome != "B", $sformatf(
          "%s: %0d bytes delivered %0d cycles after arrival, before the sources resumed",
          what, bytes, done_at - r.arrival));
  if (outcome == "B")
    check(bytes == 4 * (len - 1), $sformatf("%s: %0d bytes taken at once from a pool of %0d words",
                                            what, bytes, len - 1));
endtask

task automatic test_zeroize_take();
  int funcs[2] = '{0, 2};
  int lens[3] = '{2, 9, 16};
  string row;
  string reset_offsets;
  string outcome;
  longint offset;
  longint first_offset;
  set_sideband(1, 4, 16'h0800, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  for (int all = 0; all <= 1; all++) begin
    foreach (funcs[i]) begin
      foreach (lens[j]) begin
        row = "";
        reset_offsets = "";
        for (int delay = -20; delay <= 20; delay++) begin
          meet_zeroize(funcs[i], all, lens[j], delay, outcome, offset);
          if (delay == -20) first_offset = offset;
          row = {row, outcome};
          if (outcome == "R") reset_offsets = {reset_offsets, $sformatf(" %0d", offset)};
        end
        $display("zeroize_take: function %0d, %s, %2d DW, offsets %0d to %0d: %s, reset at%s",
                 funcs[i], all ? "all pools" : "one pool ", lens[j], first_offset, offset, row,
                 reset_offsets);
      end
    end
  end

  foreach (meet_counts[k]) $display("zeroize_take: %0d reads with outcome %s", meet_counts[k], k);
  check(meet_counts.exists("R"), "no read in the sweep completed with the reset flag");
endtask

// KNOWN-ANSWER RERUN WITH A HELD DRAIN
// With no function active the pool manager takes no digest, so finished
// windows wait in the conditioner. A rerun written then must drain them
// first, and header bit 19 must read 1 until they have left, 0 while the
// test runs and 1 again once CND_STATUS shows the pass.
bit kat_polling;
cm_req kat_polls[$];

task automatic header_polls(int f);
  cm_req r;
  while (kat_polling) begin
    window_read(f, 1, r);
    watch(r);
    kat_polls.push_back(r);
    repeat ($urandom_range(20, 5)) @(posedge clk);
  end
endtask

task automatic read_drops(output longint drops);
  bit [31:0] value;
  drops = 0;
  for (int s = 0; s < CM_NSRC; s++) begin
    read_reg(0, CM_SRC_STATS + 16'(16 * s) + CM_SRC_DROPS, value);
    drops += value;
  end
endtask

task automatic test_kat_drain();
  cm_req status;
  bit [31:0] value;
  bit [31:0] held;
  bit [31:0] digests;
  bit [31:0] drained = 0;
  longint drops_before;
  longint drops_after;
  longint released;
  longint busy_arrival = 0;
  longint pass_done = 0;
  int held_polls = 0;
  int held_low = 0;
  int test_polls = 0;
  int test_low = 0;
  int rose_again = 0;
  int after_polls = 0;
  int after_low = 0;
  bit busy_before = 1;
  set_sideband(1, 4, 16'h0600, 16'h0001, 16'h0001);
  start_env();
  apply_reset(20);
  wait_healthy(SRC_ALL, 20000);

  // The conditioner backs up: no digest is taken and the sources drop windows
  repeat (3000) @(posedge clk);
  read_reg(0, CM_CND_DIGESTS, held);
  read_drops(drops_before);
  repeat (3000) @(posedge clk);
  read_reg(0, CM_CND_DIGESTS, digests);
  read_drops(drops_after);
  check(digests == held && drops_after > drops_before, $sformatf(
        "conditioner not backed up: CND_DIGESTS %0d to %0d, SRC_DROPS %0d to %0d",
        held, digests, drops_before, drops_after));

  // Rerun with the drain held for 2,000 cycles
  kat_polling = 1;
  ctrl.old_words_ok = 1;
  fork
    header_polls(2);
  join_none
  repeat (300) @(posedge clk);
  write_reg(0, CM_CND_CTRL, 32'h1 << CM_CND_CTRL_KAT_RUN);
  repeat (2000) @(posedge clk);
  read_reg(0, CM_CND_STATUS, value);
  check(value[CM_CND_ST_KAT_BUSY] && !value[CM_CND_ST_ENABLED], $sformatf(
        "CND_STATUS %h while the drain is held", value));
  read_reg(0, CM_CND_DIGESTS, digests);
  check(digests == held, $sformatf("CND_DIGESTS %0d to %0d while no function was active", held,
                                   digests));

  // VF 3 becomes active and takes the drained digests. A count read between
  // two busy status reads was reached before the pass, and the test still
  // ran when the last busy status read arrived.
  released = vif.cycle;
  fork
    keep_active(3, 200, released + 8000);
  join_none
  while (busy_before && vif.cycle < released + 8000) begin
    guest[0].reg_read(CM_CND_STATUS, 1, status);
    take_over(status);
    wait_done(status, 4000);
    value = status.first_dw;
    if (value[CM_CND_ST_KAT_BUSY]) begin
      drained = digests - held;
      busy_arrival = status.arrival;
    end
    busy_before = value[CM_CND_ST_KAT_BUSY];
    if (busy_before) read_reg(0, CM_CND_DIGESTS, digests);
  end
  pass_done = vif.cycle;
  check(value[3:0] == 4'b1010, $sformatf("CND_STATUS %h at the end of the rerun", value));
  check(drained > 0, "no drained digest reached a pool before the pass");
  repeat (1000) @(posedge clk);
  kat_polling = 0;
  while (ctrl.inflight(guest[2].rid) > 0) @(posedge clk);
  repeat (20) @(posedge clk);
  ctrl.old_words_ok = 0;

  // Each header was built between its arrival and its completion
  foreach (kat_polls[i]) begin
    cm_req r = kat_polls[i];
    bit flag = r.header_dw[CM_EH_CND_OK];
    longint done_at = done_cycle(r);
    if (done_at <= released) begin
      held_polls++;
      held_low += !flag;
    end else if (r.arrival > released && done_at < busy_arrival) begin
      test_polls++;
      if (!flag) test_low++;
      else if (test_low > 0) rose_again++;
    end else if (r.arrival > pass_done) begin
      after_polls++;
      after_low += !flag;
    end
  end
  check(held_polls >= 100 && held_low == 0, $sformatf(
        "%0d of %0d header polls up to the release of the drain read bit 19 as 0", held_low,
        held_polls));
  check(test_low > 0 && rose_again == 0, $sformatf(
        "bit 19 during the test: %0d of %0d polls read 0, %0d read 1 after a 0", test_low,
        test_polls, rose_again));
  check(after_polls >= 20 && after_low == 0, $sformatf(
        "%0d of %0d header polls after the pass read bit 19 as 0", after_low, after_polls));
  $display(
      "kat_drain: %0d digests held, %0d drained after %0d cycles held, pass seen %0d cycles after the release",
      held, drained, released - kat_polls[0].arrival, pass_done - released);
  $display("kat_drain: bit 19 polls: %0d held (%0d low), %0d in the rerun (%0d low), %0d after",
           held_polls, held_low, test_polls, test_low, after_polls);
endtask
