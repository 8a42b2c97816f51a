`timescale 1ns / 1ps

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"
  `include "bench_harness.svh"

  // TRAFFIC
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      guest[f].window_read($urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  // Reads that the models judge as they complete
  task automatic register_loop(int f, int max_gap);
    cm_req r;
    while (traffic_on) begin
      int pick = $urandom_range(9);
      bit [15:0] off;
      if (pick < 6) off = ring_regs[$urandom_range($size(ring_regs)-1)];
      else if (pick < 8) off = 4 * $urandom_range(CM_FN_MSGS / 4);
      else off = CM_REGION_MSIX + 16'(4 * $urandom_range(7));
      guest[f].reg_read(off, $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic ring_loop(int f, longint stop_cycle);
    ring[f].run(stop_cycle);
  endtask

  `include "ring_tests.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ring_basic";
    credits_at_boot  = 1;
    plain_flr        = 1;
    exact_ring_stats = 1;
    build_env(0, "ring_expect.txt");
    $display("test %s", test_name);

    case (test_name)
      "ring_basic": test_ring_basic();
      "ring_full": test_ring_full();
      "ring_shutdown": test_ring_shutdown();
      "ring_mixed": test_ring_mixed();
      "ring_throughput": test_ring_throughput();
      "msix_table": test_msix_table();
      "ring_ded": test_ring_ded();
      "ring_min_cap": test_ring_min_cap();
      "ring_zeroize": test_ring_zeroize();
      "ring_stress": test_ring_stress();
      "ring_wb_drop": test_ring_wb_drop();
      "ring_wb_count": test_ring_wb_count();
      "ring_reenable_taken": test_ring_reenable_taken();
      "ring_doorbell_at_enable": test_ring_doorbell_at_enable();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    finish_test();
  end
endmodule
