module tb_gl_reset;
  import cm_dv_pkg::*;

  `include "harness.svh"

  int errors;
  int cycles_after;

  bit seen_unknown [string];
  bit idle_unknown [string];

  // OUTPUT CHECKS
  // Count a port once, at the first cycle it shows X or Z
  function automatic void check_known(string port, bit unknown);
    if (!unknown || seen_unknown.exists(port)) return;
    seen_unknown[port] = 1;
    errors++;
    $error("[%0d] %s unknown after reset", vif.cycle, port);
  endfunction

  // Payload with its valid low may be X and is only noted
  function automatic void note_idle(string port, bit unknown);
    if (unknown) idle_unknown[port] = 1;
  endfunction

  task automatic check_outputs();
    check_known("rx_ready", $isunknown(vif.rx_ready));
    check_known("rx_np_ok", $isunknown(vif.rx_np_ok));
    check_known("tx_valid", $isunknown(vif.tx_valid));
    check_known("err_valid", $isunknown(vif.err_valid));
    check_known("flr_done", $isunknown(vif.flr_done));
    check_known("seed_req_ready", $isunknown(vif.seed_req_ready));
    check_known("seed_rsp_valid", $isunknown(vif.seed_rsp_valid));

    if (vif.tx_valid === 1'b1) begin
      check_known("tx_sop", $isunknown(vif.tx_sop));
      check_known("tx_eop", $isunknown(vif.tx_eop));
      check_known("tx_data", $isunknown(vif.tx_data));
    end else begin
      note_idle("tx_sop", $isunknown(vif.tx_sop));
      note_idle("tx_eop", $isunknown(vif.tx_eop));
      note_idle("tx_data", $isunknown(vif.tx_data));
    end

    if (vif.err_valid === 1'b1) begin
      check_known("err_func", $isunknown(vif.err_func));
      check_known("err_type", $isunknown(vif.err_type));
      check_known("err_hdr_valid", $isunknown(vif.err_hdr_valid));
      check_known("err_overflow", $isunknown(vif.err_overflow));
      if (vif.err_hdr_valid === 1'b1) check_known("err_hdr", $isunknown(vif.err_hdr));
    end else begin
      note_idle("err_func", $isunknown(vif.err_func));
      note_idle("err_type", $isunknown(vif.err_type));
      note_idle("err_hdr_valid", $isunknown(vif.err_hdr_valid));
      note_idle("err_overflow", $isunknown(vif.err_overflow));
      note_idle("err_hdr", $isunknown(vif.err_hdr));
    end
  endtask

  // No port accepts or offers a transfer while reset is asserted
  function automatic void check_quiet();
    if ({vif.rx_ready, vif.rx_np_ok, vif.tx_valid, vif.err_valid, vif.flr_done, vif.seed_req_ready,
         vif.seed_rsp_valid} === '0)
      return;
    errors++;
    $error(
        "[%0d] during reset: rx_ready %b rx_np_ok %b tx_valid %b err_valid %b flr_done %h seed_req_ready %b seed_rsp_valid %b",
        vif.cycle, vif.rx_ready, vif.rx_np_ok, vif.tx_valid, vif.err_valid, vif.flr_done,
        vif.seed_req_ready, vif.seed_rsp_valid);
  endfunction

  // IDLE INPUTS
  `include "idle_inputs.svh"

  task automatic drive_idle();
    drive_idle_inputs(1'b1, 6'(CM_NVF), 16'h0100);
    vif.src_bit   = '0;
    vif.src_valid = '0;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("CYCLES_AFTER=%d", cycles_after)) cycles_after = 200;
    drive_idle();

    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    repeat (20) begin
      @(negedge clk);
      check_quiet();
    end
    @(posedge clk);
    vif.rst_n <= 1'b1;

    repeat (cycles_after) begin
      @(negedge clk);
      check_outputs();
    end

    foreach (idle_unknown[port]) $display("note: %s unknown while its valid is low", port);
    if (errors > 0) $fatal(1, "reset from X failed: %0d errors", errors);
    $display("reset from X passed: control outputs known for %0d cycles after reset", cycles_after);
    $finish;
  end
endmodule
