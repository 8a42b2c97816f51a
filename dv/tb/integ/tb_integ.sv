`timescale 1ns / 1ps

// Chamomile-EP and the CTR_DRBG engine joined at the seed port, with EP traffic running.
// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;
  import cm_drbg_model_pkg::*;

  `include "harness.svh"
  `include "bench_harness.svh"

  // ENGINE
  cm_drbg_if dvif (.clk(clk));

  cm_drbg u_drbg (
      .clk              (clk),
      .rst_n            (dvif.rst_n),
      .cmd_valid        (dvif.cmd_valid),
      .cmd_ready        (dvif.cmd_ready),
      .cmd_sop          (dvif.cmd_sop),
      .cmd_eop          (dvif.cmd_eop),
      .cmd_data         (dvif.cmd_data),
      .rsp_valid        (dvif.rsp_valid),
      .rsp_ready        (dvif.rsp_ready),
      .rsp_data         (dvif.rsp_data),
      .rsp_instance     (dvif.rsp_instance),
      .rsp_tag          (dvif.rsp_tag),
      .rsp_last         (dvif.rsp_last),
      .rsp_status       (dvif.rsp_status),
      .seed_req_valid   (dvif.seed_req_valid),
      .seed_req_ready   (vif.seed_req_ready),
      .seed_req_instance(dvif.seed_req_instance),
      .seed_req_gen     (dvif.seed_req_gen),
      .seed_rsp_valid   (vif.seed_rsp_valid),
      .seed_rsp_ready   (dvif.seed_rsp_ready),
      .seed_rsp_instance(vif.seed_rsp_instance),
      .seed_rsp_gen     (vif.seed_rsp_gen),
      .seed_rsp_data    (vif.seed_rsp_data),
      .seed_rsp_last    (vif.seed_rsp_last),
      .seed_rsp_status  (vif.seed_rsp_status),
      .reg_valid        (dvif.reg_valid),
      .reg_ready        (dvif.reg_ready),
      .reg_write        (dvif.reg_write),
      .reg_addr         (dvif.reg_addr),
      .reg_wdata        (dvif.reg_wdata),
      .reg_rvalid       (dvif.reg_rvalid),
      .reg_rdata        (dvif.reg_rdata),
      .flr_req          (vif.flr_req),
      .flr_done         (dvif.flr_done),
      .err_valid        (dvif.err_valid),
      .err_instance     (dvif.err_instance),
      .err_cause        (dvif.err_cause),
      .kat_fail         (dvif.kat_fail)
  );

  integ_engine u_engine (
      .clk(clk),
      .vif(dvif)
  );

  // SEED PORT
  // The EP interface gives its engine-side seed signals an idle value, so
  // the engine's outputs are copied onto them rather than assigned.
  always @* begin
    vif.seed_req_valid    = dvif.seed_req_valid;
    vif.seed_req_instance = dvif.seed_req_instance;
    vif.seed_req_gen      = dvif.seed_req_gen;
    vif.seed_rsp_ready    = dvif.seed_rsp_ready;
  end

  assign dvif.rst_n             = vif.rst_n;
  assign dvif.flr_req           = vif.flr_req;
  assign dvif.seed_req_ready    = vif.seed_req_ready;
  assign dvif.seed_rsp_valid    = vif.seed_rsp_valid;
  assign dvif.seed_rsp_instance = vif.seed_rsp_instance;
  assign dvif.seed_rsp_gen      = vif.seed_rsp_gen;
  assign dvif.seed_rsp_data     = vif.seed_rsp_data;
  assign dvif.seed_rsp_last     = vif.seed_rsp_last;
  assign dvif.seed_rsp_status   = vif.seed_rsp_status;

  cm_seed_agent seeds;

  `include "integ_tests.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "seed_owner";
    build_env(0, "integ_expect.txt");
    seeds = new(vif, ref_model, ctrl);
    seeds.passive = 1;
    seeds.run();
    $display("test %s", test_name);

    case (test_name)
      "seed_owner": test_seed_owner();
      "low_weight": test_low_weight();
      "ring_cap2": test_ring_cap2();
      "throughput": test_throughput();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    finish_integ();
  end
endmodule
