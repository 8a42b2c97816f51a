`timescale 1ns / 1ps

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"
  `include "bench_harness.svh"
  `include "health_paths.svh"
  `include "random_tests.svh"

  // Kept static because the simulator refuses a force inside an automatic task
  task kat_break(bit on);
    if (on) force `CM_PATH_KAT_BREAK = 1'b1;
    else release `CM_PATH_KAT_BREAK;
  endtask

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    build_env(1, "random_expect.txt");
    $display("test %s", test_name);

    case (test_name)
      "random": test_random();
      default:  $fatal(1, "unknown test %s", test_name);
    endcase

    finish_test();
  end
endmodule
