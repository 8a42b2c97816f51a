// DIRECTED TESTS

localparam int OP_INST = CM_DRBG_OP_INST;
localparam int OP_RESEED = CM_DRBG_OP_RESEED;
localparam int OP_GEN = CM_DRBG_OP_GEN;
localparam int OP_UNINST = CM_DRBG_OP_UNINST;

// A command of any shape: beats counts every beat up to eop, and sop_at
// raises cmd_sop on one later beat as well
task automatic send_shaped(int op, int inst6, int count, bit pr, bit has_str, int beats,
                           int sop_at = 0);
  bit [127:0] data[$];
  bit sop[$];
  bit eop[$];
  int tag = take_tag(inst6);
  for (int k = 0; k < beats; k++) begin
    data.push_back(k == 0 ? first_beat(op, inst6, tag, count, pr, has_str) : {
                   $urandom(), $urandom(), $urandom(), $urandom()});
    sop.push_back(k == 0 || k == sop_at);
    eop.push_back(k == beats - 1);
  end
  send_beats(data, sop, eop);
endtask

// A command sent once the instance holds fewer than two
task automatic queue_cmd(int op, int inst, int count = 1, bit pr = 0, bit has_str = 0);
  while (model.held_max(inst) >= 2 || model.has_maybe(inst)) @(posedge clk);
  cmd(op, inst, count, pr, has_str);
endtask

// Every malformed form, sent to one instance
task automatic every_malformed(int f);
  send_shaped(0, f, 1, 0, 0, 1);
  send_shaped(5, f, 1, 0, 0, 1);
  send_shaped(6, f, 1, 0, 0, 1);
  send_shaped(7, f, 1, 0, 1, 4);
  send_shaped(OP_GEN, f, 1, 0, 1, 1);
  send_shaped(OP_GEN, f, 1, 0, 0, 4);
  send_shaped(OP_RESEED, f, 1, 0, 1, 2);
  send_shaped(OP_INST, f, 1, 0, 1, 3);
  send_shaped(OP_INST, f, 1, 0, 1, 5);
  send_shaped(OP_GEN, f, 1, 0, 1, 6);
  send_shaped(OP_UNINST, f, 1, 0, 0, 2);
  send_shaped(OP_GEN, f, 0, 0, 0, 1);
  send_shaped(OP_GEN, f, 257, 0, 0, 1);
  send_shaped(OP_GEN, f, 511, 1, 1, 4);
  send_shaped(OP_UNINST, f, 1, 0, 1, 4);
endtask

task automatic dropped_beats();
  bit [127:0] data[$];
  bit sop[$];
  bit eop[$];
  data = '{128'h3, 128'h0};
  sop = '{0, 0};
  eop = '{0, 1};
  send_beats(data, sop, eop);
  data = '{128'h1};
  sop = '{0};
  eop = '{1};
  send_beats(data, sop, eop);
endtask

task automatic test_commands();
  int tag;
  bit [127:0] data[$];
  bit sop[$];
  bit eop[$];
  boot();

  // Uninstantiated
  cmd(OP_GEN, 0, 1);
  cmd(OP_RESEED, 0, 1, 0, 1);
  cmd(OP_UNINST, 0);
  settle(0);

  // Each command with and without its string
  cmd(OP_INST, 0);
  cmd(OP_GEN, 0, 1);
  settle(0);
  cmd(OP_GEN, 0, 3, 0, 1);
  cmd(OP_RESEED, 0);
  settle(0);
  cmd(OP_RESEED, 0, 1, 0, 1);
  cmd(OP_GEN, 0, 256);
  settle(0);
  cmd(OP_INST, 0, 1, 0, 1);
  cmd(OP_GEN, 0, 2, 1, 1);
  settle(0);
  cmd(OP_UNINST, 0);
  cmd(OP_GEN, 0, 1);
  settle(0);

  // Count and prediction resistance are ignored outside generate
  cmd(OP_INST, 1, 0, 1, 1);
  cmd(OP_RESEED, 1, 300, 1);
  settle(1);
  cmd(OP_GEN, 1, 5);
  cmd(OP_UNINST, 1, 0, 1);
  settle(1);

  // cmd_sop on a later beat is ignored
  cmd(OP_INST, 2);
  settle(2);
  send_shaped(OP_GEN, 2, 4, 0, 1, 4, 2);
  settle(2);

  // NO_ENTROPY
  u_seed.plan[3].push_back(ANS_EMPTY);
  cmd(OP_INST, 3);
  settle(3);
  cmd(OP_INST, 3);
  cmd(OP_GEN, 3, 2);
  settle(3);

  // BUSY: the first command cannot end while its output waits
  rsp_hold = 1;
  cmd(OP_GEN, 3, 256);
  cmd(OP_GEN, 3, 1);
  repeat (100) @(posedge clk);
  cmd(OP_GEN, 3, 1);
  cmd(OP_UNINST, 3);
  send_shaped(OP_GEN, 3, 0, 0, 0, 1);
  rsp_hold = 0;
  settle(3);

  // ABORTED, and BAD_COMMAND ahead of it
  cmd(OP_INST, 4);
  settle(4);
  fork
    flr(4, 60, 1);
    begin
      repeat (2 * EDGE + 20) @(posedge clk);
      send_shaped(OP_GEN, 4, 0, 0, 0, 1);
    end
  join
  settle(4);
  cmd(OP_GEN, 4, 1);
  settle(4);

  // FAILED from a double error in the state store
  cmd(OP_INST, 5);
  settle(5);
  inject_double(5);
  cmd(OP_GEN, 5, 1);
  settle(5);
  cmd(OP_GEN, 5, 1);
  cmd(OP_INST, 5);
  settle(5);
  cmd(OP_UNINST, 5);
  settle(5);

  // BAD_COMMAND in every form, on an uninstantiated and a ready instance
  every_malformed(6);
  cmd(OP_INST, 6);
  settle(6);
  every_malformed(6);
  send_shaped(OP_GEN, 33, 1, 0, 0, 1);
  send_shaped(OP_GEN, 40, 1, 0, 0, 1);
  send_shaped(OP_RESEED, 63, 1, 0, 1, 4);
  send_shaped(OP_INST, 34, 1, 0, 0, 1);
  dropped_beats();
  cmd(OP_GEN, 6, 2);
  settle(6);
  quiescent_checks();
endtask

task automatic test_back_to_back();
  boot();
  cmd(OP_INST, 5, 1, 0, 1);
  settle(5);
  for (int pass = 0; pass < 2; pass++) begin
    rsp_ready_pct = pass ? 60 : 100;
    cmd_gap_pct   = pass ? 30 : 0;
    for (int k = 0; k < 50; k++) begin
      int pick = $urandom_range(99);
      while (model.unanswered(5) >= 2 || model.has_maybe(5)) @(posedge clk);
      if (pick < 60) cmd(OP_GEN, 5, $urandom_range(64, 1), 0, $urandom_range(1));
      else if (pick < 75) cmd(OP_GEN, 5, $urandom_range(256, 200), 0, $urandom_range(1));
      else if (pick < 90) cmd(OP_RESEED, 5, 1, 0, $urandom_range(1));
      else cmd(OP_GEN, 5, 1, 0, 1);
    end
    settle(5);
  end
  rsp_ready_pct = 100;
  cmd_gap_pct = 0;
  quiescent_checks();
endtask

task automatic test_pred_res();
  boot();
  cmd(OP_INST, 6);
  settle(6);

  // Prediction resistance, without and with additional input
  cmd(OP_GEN, 6, 4, 1, 0);
  cmd(OP_GEN, 6, 4, 1, 1);
  settle(6);
  cmd(OP_GEN, 6, 3, 0, 1);
  settle(6);

  // Interval 2: the counter goes 1, 2, 3 and the third generate reseeds
  drain();
  set_interval(2);
  for (int k = 0; k < 8; k++) begin
    cmd(OP_GEN, 6, $urandom_range(8, 1), 0, k % 2);
    settle(6);
  end
  cmd(OP_RESEED, 6, 1, 0, 1);
  for (int k = 0; k < 4; k++) queue_cmd(OP_GEN, 6, 2, 0, 1);
  settle(6);

  // Interval 1 and 0
  drain();
  set_interval(1);
  for (int k = 0; k < 4; k++) begin
    cmd(OP_GEN, 6, 2, 0, k % 2);
    settle(6);
  end
  drain();
  set_interval(0);
  for (int k = 0; k < 4; k++) begin
    cmd(OP_GEN, 6, 3, k == 3, k % 2);
    settle(6);
  end

  // The upper half of the interval counts
  drain();
  set_interval(48'h1_0000_0000);
  for (int k = 0; k < 3; k++) queue_cmd(OP_GEN, 6, 2, 0, 1);
  settle(6);
  drain();
  set_interval(CM_DRBG_INTERVAL_RESET);
  quiescent_checks();
endtask

task automatic test_busy();
  boot();
  cmd(OP_INST, 7);
  cmd(OP_INST, 8);
  settle(7);
  settle(8);

  // Output held up: two held, the third and later refused
  rsp_hold = 1;
  cmd(OP_GEN, 7, 256, 0, 1);
  cmd(OP_GEN, 7, 1);
  repeat (200) @(posedge clk);
  reg_check(CM_DRBG_R_INST + 4 * 7, "INST_STATUS(7) with two held");
  cmd(OP_GEN, 7, 1);
  cmd(OP_RESEED, 7, 1, 0, 1);
  cmd(OP_UNINST, 7);

  // The command port keeps taking other instances' commands, with three
  // refusals queued of the four the queue holds
  cmd(OP_GEN, 8, 2);
  cmd(OP_GEN, 9, 2);
  rsp_hold = 0;
  cmd(OP_INST, 7);
  settle(7);
  settle(8);
  settle(9);

  // Held up by a seed that does not come
  drain();
  set_timeout(600);
  u_seed.plan[8].push_back(ANS_SILENT);
  cmd(OP_RESEED, 8);
  cmd(OP_GEN, 8, 1);
  repeat (50) @(posedge clk);
  cmd(OP_GEN, 8, 1, 1);
  cmd(OP_GEN, 8, 2);
  settle(8);
  cmd(OP_GEN, 8, 2);
  settle(8);
  drain();
  set_timeout(CM_DRBG_TIMEOUT_RESET);
  quiescent_checks();
endtask

task automatic test_seed_late();
  boot();
  set_timeout(300);

  // The answer to the first request comes with the second one out
  u_seed.plan[10].push_back(ANS_LATE_NEXT);
  cmd(OP_INST, 10, 1, 0, 1);
  settle(10);
  cmd(OP_INST, 10, 1, 0, 1);
  cmd(OP_GEN, 10, 2);
  settle(10);

  // Late with nothing outstanding
  u_seed.plan[10].push_back(ANS_LATE);
  cmd(OP_RESEED, 10);
  settle(10);
  cmd(OP_GEN, 10, 2, 0, 1);
  settle(10);
  drain();

  // A prediction-resistance generate: late answer, then a generate that reseeds
  u_seed.plan[10].push_back(ANS_LATE_NEXT);
  cmd(OP_GEN, 10, 3, 1, 1);
  settle(10);
  cmd(OP_GEN, 10, 3, 1);
  settle(10);

  // Two instances at once, one answered late
  u_seed.plan[11].push_back(ANS_LATE_NEXT);
  cmd(OP_INST, 11);
  cmd(OP_RESEED, 10, 1, 0, 1);
  settle(11);
  cmd(OP_INST, 11);
  cmd(OP_GEN, 11, 4);
  cmd(OP_GEN, 10, 4);
  settle(10);
  settle(11);
  drain();
  quiescent_checks();
endtask

task automatic test_seed_fail();
  int kinds[$] = '{ANS_EMPTY, ANS_UNHEALTHY, ANS_RESET, ANS_SILENT};
  boot();
  set_timeout(400);
  cmd(OP_INST, 11);
  cmd(OP_GEN, 11, 2);
  settle(11);

  // Every failure on a reseed; the state is unchanged, as the next generate shows
  foreach (kinds[k]) begin
    u_seed.plan[11].push_back(kinds[k]);
    cmd(OP_RESEED, 11, 1, 0, k % 2);
    settle(11);
    cmd(OP_GEN, 11, 2);
    settle(11);
  end

  // And on a generate that must reseed
  foreach (kinds[k]) begin
    u_seed.plan[11].push_back(kinds[k]);
    cmd(OP_GEN, 11, 3, 1, k % 2);
    settle(11);
    cmd(OP_GEN, 11, 3);
    settle(11);
  end

  // An instantiate over a ready instance keeps the old state
  u_seed.plan[11].push_back(ANS_UNHEALTHY);
  cmd(OP_INST, 11, 1, 0, 1);
  cmd(OP_GEN, 11, 1);
  settle(11);

  // Interval-forced reseed that fails
  drain();
  set_interval(0);
  u_seed.plan[11].push_back(ANS_RESET);
  cmd(OP_GEN, 11, 2, 0, 1);
  cmd(OP_GEN, 11, 2);
  settle(11);
  drain();
  set_interval(CM_DRBG_INTERVAL_RESET);

  // A zero timeout ends every request
  set_timeout(0);
  cmd(OP_RESEED, 11);
  cmd(OP_INST, 12);
  settle(11);
  settle(12);
  drain();
  set_timeout(400);
  cmd(OP_GEN, 11, 2);
  cmd(OP_INST, 12);
  cmd(OP_GEN, 12, 2);
  settle(11);
  settle(12);
  quiescent_checks();
endtask

task automatic test_ded();
  boot();
  cmd(OP_INST, 12);
  cmd(OP_GEN, 12, 2);
  settle(12);

  // Double error: FAILED until uninstantiate
  inject_double(12);
  cmd(OP_GEN, 12, 2);
  settle(12);
  reg_check(CM_DRBG_R_INST + 4 * 12, "INST_STATUS(12) after the double error");
  cmd(OP_GEN, 12, 1);
  cmd(OP_RESEED, 12, 1, 0, 1);
  settle(12);
  cmd(OP_INST, 12);
  settle(12);
  cmd(OP_UNINST, 12);
  settle(12);
  cmd(OP_INST, 12);
  cmd(OP_GEN, 12, 2);
  settle(12);

  // Single error: corrected and counted, the data unchanged
  cmd(OP_INST, 13);
  cmd(OP_GEN, 13, 2);
  settle(13);
  inject_single(13);
  cmd(OP_GEN, 13, 4, 0, 1);
  settle(13);
  cmd(OP_GEN, 13, 2);
  settle(13);

  // Double error met by a reseed, then an FLR leaves the failed state
  inject_double(13);
  cmd(OP_RESEED, 13);
  settle(13);
  flr(13);
  cmd(OP_INST, 13);
  cmd(OP_GEN, 13, 2);
  settle(13);
  quiescent_checks();
endtask

// Background traffic on a few instances, for the FLR and reset tests
bit background_on;

task automatic background(int f);
  cmd(OP_INST, f, 1, 0, 1);
  while (background_on) begin
    while ((model.unanswered(f) >= 2 || model.has_maybe(f)) && background_on) @(posedge clk);
    if (!background_on) break;
    if ($urandom_range(9) == 0) cmd(OP_RESEED, f, 1, 0, $urandom_range(1));
    else cmd(OP_GEN, f, $urandom_range(64, 1), $urandom_range(9) == 0, $urandom_range(1));
    repeat ($urandom_range(20)) @(posedge clk);
  end
endtask

task automatic start_background(int first, int last);
  background_on = 1;
  for (int f = first; f <= last; f++) begin
    fork
      automatic int g = f;
      background(g);
    join_none
  end
endtask

task automatic test_flr();
  int f = 14;
  boot();
  start_background(20, 24);

  // Mid-output
  cmd(OP_INST, f);
  settle(f);
  cmd(OP_GEN, f, 256, 0, 1);
  while (model.queue[f].size() != 0 && model.queue[f][0].delivered < 40) @(posedge clk);
  flr(f);
  reg_check(CM_DRBG_R_INST + 4 * f, "INST_STATUS after FLR mid-output");
  cmd(OP_GEN, f, 1);
  settle(f);

  // Update blocks in the pipeline, at several distances from the close
  for (int d = 2; d <= 30; d += 7) begin
    cmd(OP_INST, f, 1, 0, 1);
    settle(f);
    cmd(OP_GEN, f, 1, 0, 1);
    repeat (d) @(posedge clk);
    flr(f);
    settle(f);
  end

  // Seed outstanding
  cmd(OP_INST, f);
  settle(f);
  u_seed.plan[f].push_back(ANS_SILENT);
  cmd(OP_RESEED, f, 1, 0, 1);
  while (!model.req_out[f]) @(posedge clk);
  repeat (10) @(posedge clk);
  flr(f);

  // Seed answered just after the FLR
  cmd(OP_INST, f);
  settle(f);
  u_seed.lat_min = 30;
  u_seed.lat_max = 30;
  cmd(OP_GEN, f, 2, 1);
  while (!model.req_out[f]) @(posedge clk);
  repeat (26) @(posedge clk);
  flr(f);
  u_seed.lat_min = 4;
  u_seed.lat_max = 60;

  // A command waiting behind one whose output is held up: the ABORTED beat
  cmd(OP_INST, f);
  settle(f);
  rsp_hold = 1;
  cmd(OP_GEN, f, 200);
  cmd(OP_GEN, f, 3);
  repeat (300) @(posedge clk);
  rsp_hold = 0;
  while (model.queue[f].size() != 0 && model.queue[f][0].delivered < 5) @(posedge clk);
  rsp_hold = 1;
  fork
    flr(f);
    begin
      repeat (100) @(posedge clk);
      rsp_hold = 0;
    end
  join

  // A command during the FLR is refused ABORTED
  cmd(OP_INST, f);
  settle(f);
  flr(f, 40, 1);
  cmd(OP_INST, f);
  cmd(OP_GEN, f, 2);
  settle(f);

  // Two FLRs of one instance three cycles apart
  cmd(OP_INST, f);
  settle(f);
  for (int k = 0; k < 2; k++) begin
    longint start;
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    while (!vif.flr_done[f] && vif.cycle < start + 4000) @(posedge clk);
    check(vif.flr_done[f], $sformatf("no flr_done[%0d] within 4000 cycles", f));
    vif.flr_req[f] <= 1'b0;
    repeat (k == 0 ? 3 : EDGE + 4) @(posedge clk);
  end
  cmd(OP_GEN, f, 1);
  settle(f);

  // FLR of a failed instance
  inject_double(f);
  cmd(OP_GEN, f, 1);
  settle(f);
  flr(f);
  cmd(OP_GEN, f, 1);
  settle(f);

  background_on = 0;
  quiescent_checks();
endtask

task automatic test_reset();
  bit [31:0] value;
  longint release_at;
  boot();
  set_interval(48'h0000_1234_5678);
  set_timeout(777);
  start_background(0, 6);
  repeat (3000) @(posedge clk);

  // Reset in traffic, with a command and a register read waiting through it
  background_on = 0;
  while (cmd_lock) @(posedge clk);
  cmd_lock = 1;
  while (reg_lock) @(posedge clk);
  reg_lock = 1;
  vif.rst_n <= 1'b0;
  vif.cmd_valid <= 1'b1;
  vif.cmd_sop <= 1'b1;
  vif.cmd_eop <= 1'b1;
  vif.cmd_data <= first_beat(OP_INST, 0, take_tag(0), 1, 0, 0);
  vif.reg_valid <= 1'b1;
  vif.reg_write <= 1'b0;
  vif.reg_addr <= CM_DRBG_R_INTERVAL_LO;
  repeat (8) @(posedge clk);
  first_cmd_cycle = -1;
  vif.rst_n <= 1'b1;
  @(posedge clk);
  while (!vif.reg_ready) @(posedge clk);
  vif.reg_valid <= 1'b0;
  @(posedge clk);
  check(vif.reg_rvalid === 1'b1 && vif.reg_rdata === CM_DRBG_INTERVAL_RESET[31:0], $sformatf(
        "first read after reset: rvalid %b data %h", vif.reg_rvalid, vif.reg_rdata));
  reg_lock = 0;
  while (!first_ready_seen) @(posedge clk);
  @(posedge clk);
  vif.cmd_valid <= 1'b0;
  cmd_lock = 0;
  check(first_cmd_cycle == first_ready_cycle, $sformatf(
        "command waiting through reset taken at %0d, cmd_ready first high at %0d",
        first_cmd_cycle, first_ready_cycle));
  u_seed.timeout = CM_DRBG_TIMEOUT_RESET;
  settle(0);

  // Reset values and a clean start
  check_registers();
  start_background(1, 6);
  cmd(OP_GEN, 0, 4, 0, 1);
  repeat (3000) @(posedge clk);
  background_on = 0;

  // Reset while idle, then a second epoch of traffic
  drain();
  apply_reset(4);
  wait_cmd_ready();
  start_background(0, 3);
  repeat (2000) @(posedge clk);
  background_on = 0;
  quiescent_checks();
endtask

task automatic test_kat();
  bit [31:0] status;
  boot();
  reg_read(CM_DRBG_R_STATUS, status);
  check(status[2:0] == 3'b100, $sformatf("STATUS %h after the self-test", status));
  check(vif.kat_fail === 1'b0, "kat_fail high after a passing self-test");
  cmd(OP_INST, 0, 1, 0, 1);
  cmd(OP_GEN, 0, 2);
  settle(0);
  quiescent_checks();

  // Rerun when idle: states are kept, as the next generate shows
  kat_rerun(1);
  cmd(OP_GEN, 0, 2, 0, 1);
  settle(0);
  quiescent_checks();

  // Ignored while a command is held
  rsp_hold = 1;
  cmd(OP_GEN, 0, 100);
  repeat (50) @(posedge clk);
  reg_write(CM_DRBG_R_CTRL, KAT_RUN);
  repeat (20) @(posedge clk);
  reg_read(CM_DRBG_R_STATUS, status);
  check(!status[0], $sformatf("STATUS %h: self-test rerun started while busy", status));
  check(vif.cmd_ready === 1'b1, "cmd_ready low after a KAT_RUN write while busy");
  rsp_hold = 0;
  settle(0);
  quiescent_checks();
  kat_rerun(1);
  cmd(OP_GEN, 0, 2);
  settle(0);

  // The self-test instance never reseeds for the interval, even at zero
  drain();
  set_interval(0);
  kat_rerun(1);
  cmd(OP_GEN, 0, 2);
  settle(0);
  drain();
  set_interval(CM_DRBG_INTERVAL_RESET);
endtask

task automatic test_kat_fail();
  bit [31:0] status;
  kat_expect_pass = 0;
  idle_ports();
  vif.flr_req <= '0;
  fork
    aes_fault_once();
  join_none
  apply_reset(10);
  wait_cmd_ready();
  repeat (4) @(posedge clk);
  reg_read(CM_DRBG_R_STATUS, status);
  check(status[2:0] == 3'b110, $sformatf("STATUS %h after a failed self-test", status));

  // Every command but a malformed one is refused FAILED
  cmd(OP_INST, 0);
  cmd(OP_RESEED, 0);
  cmd(OP_GEN, 0, 1);
  cmd(OP_UNINST, 0);
  cmd(OP_GEN, 32, 2, 1, 1);
  send_shaped(OP_GEN, 0, 0, 0, 0, 1);
  quiescent_checks();
  check(vif.kat_fail === 1'b1, "kat_fail fell before a rerun");

  // A clean rerun brings the engine back
  kat_rerun(1);
  cmd(OP_INST, 0);
  cmd(OP_GEN, 0, 2, 0, 1);
  settle(0);
endtask
