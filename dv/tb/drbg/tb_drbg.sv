// Testbench of the CTR_DRBG engine at its ports, against a transaction-level model.
`timescale 1ns / 1ps

module tb_drbg;
  import cm_drbg_model_pkg::*;

  localparam bit [31:0] KAT_RUN = 32'h1;

  // CLOCK AND BLOCK UNDER TEST
  logic clk = 1'b0;
  always #1 clk = ~clk;

  cm_drbg_if vif (.clk(clk));

  cm_drbg u_dut (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .cmd_valid        (vif.cmd_valid),
      .cmd_ready        (vif.cmd_ready),
      .cmd_sop          (vif.cmd_sop),
      .cmd_eop          (vif.cmd_eop),
      .cmd_data         (vif.cmd_data),
      .rsp_valid        (vif.rsp_valid),
      .rsp_ready        (vif.rsp_ready),
      .rsp_data         (vif.rsp_data),
      .rsp_instance     (vif.rsp_instance),
      .rsp_tag          (vif.rsp_tag),
      .rsp_last         (vif.rsp_last),
      .rsp_status       (vif.rsp_status),
      .seed_req_valid   (vif.seed_req_valid),
      .seed_req_ready   (vif.seed_req_ready),
      .seed_req_instance(vif.seed_req_instance),
      .seed_req_gen     (vif.seed_req_gen),
      .seed_rsp_valid   (vif.seed_rsp_valid),
      .seed_rsp_ready   (vif.seed_rsp_ready),
      .seed_rsp_instance(vif.seed_rsp_instance),
      .seed_rsp_gen     (vif.seed_rsp_gen),
      .seed_rsp_data    (vif.seed_rsp_data),
      .seed_rsp_last    (vif.seed_rsp_last),
      .seed_rsp_status  (vif.seed_rsp_status),
      .reg_valid        (vif.reg_valid),
      .reg_ready        (vif.reg_ready),
      .reg_write        (vif.reg_write),
      .reg_addr         (vif.reg_addr),
      .reg_wdata        (vif.reg_wdata),
      .reg_rvalid       (vif.reg_rvalid),
      .reg_rdata        (vif.reg_rdata),
      .flr_req          (vif.flr_req),
      .flr_done         (vif.flr_done),
      .err_valid        (vif.err_valid),
      .err_instance     (vif.err_instance),
      .err_cause        (vif.err_cause),
      .kat_fail         (vif.kat_fail)
  );

  cm_drbg_seed_src u_seed (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .seed_req_valid   (vif.seed_req_valid),
      .seed_req_ready   (vif.seed_req_ready),
      .seed_req_instance(vif.seed_req_instance),
      .seed_req_gen     (vif.seed_req_gen),
      .seed_rsp_valid   (vif.seed_rsp_valid),
      .seed_rsp_ready   (vif.seed_rsp_ready),
      .seed_rsp_instance(vif.seed_rsp_instance),
      .seed_rsp_gen     (vif.seed_rsp_gen),
      .seed_rsp_data    (vif.seed_rsp_data),
      .seed_rsp_last    (vif.seed_rsp_last),
      .seed_rsp_status  (vif.seed_rsp_status)
  );

  cm_drbg_model model;
  string        test_name;
  longint       max_cycles;
  int           test_errors;
  int           port_fd;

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

  `include "drbg_ports.svh"

  task automatic set_timeout(int cycles);
    reg_write(CM_DRBG_R_SEED_TIMEOUT, cycles);
    u_seed.timeout = cycles;
  endtask

  task automatic set_interval(longint unsigned value);
    reg_write(CM_DRBG_R_INTERVAL_LO, value[31:0]);
    reg_write(CM_DRBG_R_INTERVAL_HI, value[47:32]);
  endtask

  // Until the model owes nothing and the engine says it is idle
  task automatic drain(int budget = 20000);
    longint start = vif.cycle;
    bit [31:0] status;
    int saved = rsp_ready_pct;
    rsp_hold = 0;
    rsp_ready_pct = 100;
    u_seed.flush = 1;
    while ((!model.quiet() || u_seed.busy()) && vif.cycle < start + budget) @(posedge clk);
    check(model.quiet(), $sformatf("model still owed responses after a %0d-cycle drain", budget));
    if (!model.quiet()) model.dump();
    repeat (20) @(posedge clk);
    reg_read(CM_DRBG_R_STATUS, status);
    check(status[2], $sformatf("STATUS %h not idle with nothing owed", status));
    u_seed.flush = 0;
    rsp_ready_pct = saved;
    model.settle_dropped();
  endtask

  // Every statistic, instance status and setting against the model
  task automatic check_registers();
    reg_check(CM_DRBG_R_STATUS, "STATUS");
    reg_check(CM_DRBG_R_INTERVAL_LO, "RESEED_INTERVAL_LO");
    reg_check(CM_DRBG_R_INTERVAL_HI, "RESEED_INTERVAL_HI");
    reg_check(CM_DRBG_R_SEED_TIMEOUT, "SEED_TIMEOUT");
    reg_check(CM_DRBG_R_CTRL, "CTRL");
    for (int s = 0; s < CM_DRBG_NSTATS; s++)
      reg_check(CM_DRBG_R_STATS + 10'(4 * s), $sformatf("statistic %0d", s));
    for (int f = 0; f < NF; f++) reg_check(CM_DRBG_R_INST + 10'(4 * f), $sformatf("INST_STATUS(%0d)", f));
  endtask

  task automatic quiescent_checks();
    drain();
    check_registers();
  endtask

  // Wait until the instance has nothing owed
  task automatic settle(int f, int budget = 20000);
    longint start = vif.cycle;
    while (model.unanswered(f) != 0 && vif.cycle < start + budget) @(posedge clk);
    check(model.unanswered(f) == 0, $sformatf("instance %0d still owed responses after %0d cycles",
                                              f, budget));
  endtask

  // FLR: raise, optionally send a command in the middle, hold past flr_done
  task automatic flr(int f, int hold = 0, bit mid_command = 0);
    longint start;
    longint closed = 0;
    vif.flr_req[f] <= 1'b1;
    @(posedge clk);
    start = vif.cycle;
    if (mid_command) begin
      repeat (EDGE + 4) @(posedge clk);
      cmd(CM_DRBG_OP_GEN, f, 1);
      closed = vif.cycle;
    end
    while (!vif.flr_done[f] && vif.cycle < start + 4000) @(posedge clk);
    check(vif.flr_done[f], $sformatf("no flr_done[%0d] within 4000 cycles", f));
    repeat (hold) @(posedge clk);
    while (mid_command && vif.cycle < closed + EDGE + 4) @(posedge clk);
    vif.flr_req[f] <= 1'b0;
    repeat (EDGE + 4) @(posedge clk);
  endtask

  // Self-test rerun; the engine must be idle
  task automatic kat_rerun(bit expect_pass);
    bit [31:0] status;
    longint start;
    selftest_window = 1;
    kat_expect_pass = expect_pass;
    reg_write(CM_DRBG_R_CTRL, KAT_RUN);
    start = vif.cycle;
    do begin
      reg_read(CM_DRBG_R_STATUS, status);
    end while (status[0] && vif.cycle < start + 4000);
    check(!status[0], "self-test rerun still busy after 4000 cycles");
    check(status[1] == !expect_pass, $sformatf("STATUS %h after the rerun, fail bit expected %0b",
                                              status, !expect_pass));
    check(vif.kat_fail === !expect_pass, $sformatf("kat_fail %b after the rerun", vif.kat_fail));
    model.selftest_done(expect_pass);
    while (!vif.cmd_ready && vif.cycle < start + 4000) @(posedge clk);
    selftest_window = 0;
  endtask

  // Boot: reset, self-test, then commands may flow
  task automatic boot();
    idle_ports();
    vif.flr_req <= '0;
    apply_reset(10);
    wait_cmd_ready();
    repeat (4) @(posedge clk);
  endtask

  `include "drbg_paths.svh"
  `include "drbg_tests.svh"
  `include "drbg_random.svh"
  `include "drbg_perf.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    vif.flr_req = '0;
    vif.cmd_valid = 1'b0;
    vif.reg_valid = 1'b0;
    vif.rsp_ready = 1'b0;
    model = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "commands";
    $display("test %s", test_name);

    case (test_name)
      "commands": test_commands();
      "back_to_back": test_back_to_back();
      "pred_res": test_pred_res();
      "busy": test_busy();
      "seed_late": test_seed_late();
      "seed_fail": test_seed_fail();
      "ded": test_ded();
      "flr": test_flr();
      "reset": test_reset();
      "kat": test_kat();
      "kat_fail": test_kat_fail();
      "random": test_random();
      "throughput": test_throughput();
      "single": test_single();
      "latency": test_latency();
      "fair": test_fair();
      "flr_bound": test_flr_bound();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    quiescent_checks();
    model.final_checks();
    $fwrite(port_fd, "END %0d\n", vif.cycle);
    $fclose(port_fd);
    u_seed.close_log();
    $display(
        "summary: test %s, %0d cycles, %0d responses (%0d refusals), %0d data beats, %0d seeds taken, %0d seed answers (%0d late, %0d failed), %0d FLRs, %0d error events",
        test_name, vif.cycle, model.responses, model.refusals_seen, model.data_beats,
        model.seeds_taken, u_seed.answers, u_seed.late_answers, u_seed.failed_answers, flr_count,
        err_events);
    if (model.errors + test_errors > 0)
      $fatal(1, "test %s failed: %0d mismatches", test_name, model.errors + test_errors);
    $display("test %s passed", test_name);
    $finish;
  end
endmodule
