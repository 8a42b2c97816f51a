`timescale 1ns / 1ps

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  // The tests hold posted credits until they release them
  `define CM_BENCH_OWN_POSTED_HOLD
  `include "bench_harness.svh"

  // RINGS
  task automatic ats_ring(int f, int size_k, int threshold);
    vif.msix_en[f] = 1'b1;
    ring[f].program_msix();
    ring[f].setup(size_k, threshold);
    vif.ats_en[f] = 1'b1;
    ring[f].enable();
  endtask

  task automatic register_loop(int f, int max_gap);
    cm_req r;
    while (traffic_on) begin
      bit [15:0] off = ring_regs[$urandom_range($size(ring_regs)-1)];
      if ($urandom_range(3) == 0) off = 4 * $urandom_range(CM_FN_MSGS / 4);
      guest[f].reg_read(off, $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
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
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ats_basic";
    plain_flr = 1;
    build_env(1, "ring_expect.txt");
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
      "ats_withdraw": test_ats_withdraw();
      "ats_master_off": test_ats_master_off();
      "ats_credits_zero": test_ats_credits_zero();
      "ats_sweep_fault": test_ats_sweep_fault();
      "ats_unexp_func": test_ats_unexp_func();
      "ring_disable_race": test_ring_disable_race();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    finish_test();
  end
endmodule
