`timescale 1ns / 1ps

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"
  `include "bench_harness.svh"

  localparam int SRC_ALL = 4'hF;

  longint rx_open_at;  // first cycle with rx_ready high after the last reset
  bit rx_was_open;

  // PORT MONITORS
  // Nothing is offered or accepted while rst_n is low. The edge at cycle 0 is
  // skipped because the simulator may lay the random start state over the
  // reset that fell just before it.
  always @(posedge clk) begin
    if (vif.rst_n === 1'b0 && vif.cycle > 0) begin
      check(!vif.rx_ready && !vif.rx_np_ok && !vif.tx_valid && !vif.err_valid && vif.flr_done == 0,
            $sformatf(
            "port active in reset: rx_ready %b rx_np_ok %b tx_valid %b err_valid %b flr_done %h",
            vif.rx_ready,
            vif.rx_np_ok,
            vif.tx_valid,
            vif.err_valid,
            vif.flr_done
            ));
      rx_was_open = 0;
    end else if (vif.rst_n === 1'b1 && !rx_was_open && vif.rx_ready) begin
      rx_was_open = 1;
      rx_open_at  = vif.cycle;
    end
  end

  // Posted TLPs of function f that reached the host at or after a cycle
  function automatic int posted_since(int f, longint cycle);
    int count = 0;
    foreach (host.log[i]) if (host.log[i].func == f && host.log[i].cycle >= cycle) count++;
    return count;
  endfunction

  function automatic int entries_since(int f, longint cycle);
    int count = 0;
    foreach (host.log[i])
    if (host.log[i].func == f && host.log[i].kind == HOST_ENTRY && host.log[i].cycle >= cycle)
      count++;
    return count;
  endfunction

  task automatic send_during_reset(int f);
    cm_req r;
    guest[f].reg_read(CM_FN_ID, 1, r);
    guest[f].window_read(4, r);
    guest[f].reg_write(CM_RING_THRESH, 32'h5);
    guest[f].reg_read(CM_RING_PROD, 1, r);
  endtask

  // Function and ring registers, table and PBA against their reset values
  task automatic expect_reset_state(int f, string what);
    bit [15:0] offsets[] = '{
        CM_FN_LEVEL,
        CM_FN_DED,
        CM_FN_WORDS,
        CM_FN_READS,
        CM_FN_BUSY,
        CM_FN_HELD,
        CM_FN_MSGS,
        CM_PBA_LO,
        CM_PBA_HI
    };
    bit [31:0] value;
    foreach (offsets[i]) begin
      read_reg(f, offsets[i], value);
      check(value == 0, $sformatf(
            "%s: function %0d register %h reads %h, reset value 0", what, f, offsets[i], value));
    end
    for (int v = 0; v < 2; v++) begin
      for (int w = 0; w < 4; w++) begin
        bit [15:0] off = CM_REGION_MSIX + 16'(v * CM_MSIX_ENTRY_BYTES + 4 * w);
        read_reg(f, off, value);
        check(value == (w == 3 ? 32'h1 : 32'h0), $sformatf(
              "%s: function %0d vector %0d table DW%0d reads %h", what, f, v, w, value));
      end
    end
    if (f == 0) return;
    foreach (ring_regs[i]) begin
      bit [31:0] reset_value = ring_regs[i] == CM_RING_SIZE ? 32'd6 : 32'd0;
      read_reg(f, ring_regs[i], value);
      check(value == reset_value, $sformatf(
            "%s: VF %0d register %h reads %h, reset value %h",
            what,
            f,
            ring_regs[i],
            value,
            reset_value
            ));
    end
  endtask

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
    bit [15:0] offsets[] = '{
        CM_RING_PROD,
        CM_RING_STATUS,
        CM_RING_ENTRIES,
        CM_RING_WBS,
        CM_RING_MSGS,
        CM_RING_CTRL,
        CM_FN_MSGS,
        CM_FN_ID,
        CM_PBA_LO
    };
    while (traffic_on) begin
      guest[f].reg_read(offsets[$urandom_range($size(offsets)-1)], $urandom_range(2, 1), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic start_ring(int f, int k, int threshold, bit mask0 = 0);
    ring[f].setup(k, threshold);
    ring[f].program_msix(mask0, 0);
    ring[f].enable();
    fork
      automatic int g = f;
      ring[g].run(1 << 40);
    join_none
  endtask

  // Entropy bytes that reached function f in [start, stop): window payloads and entries
  function automatic longint delivered(int f, longint start, longint stop);
    longint bytes = 0;
    foreach (ref_model.window_log[i]) begin
      cm_expect e = ref_model.window_log[i];
      if (e.seen && e.req.func == f && e.first_cycle >= start && e.first_cycle < stop)
        bytes += e.bytes;
    end
    foreach (host.log[i])
    if (host.log[i].func == f && host.log[i].kind == HOST_ENTRY && host.log[i].cycle >= start &&
        host.log[i].cycle < stop)
      bytes += 64;
    return bytes;
  endfunction

  `include "recovery_tests.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "flr_steps";
    unfenced_flr = 1;
    build_env(test_name == "flr_inflight_ats" || test_name == "taken_held", "recovery_expect.txt");
    $display("test %s", test_name);

    case (test_name)
      "flr_steps": test_flr_steps();
      "flr_steps_pf": test_flr_steps_pf();
      "flr_refill": test_flr_refill();
      "flr_share": test_flr_share(0);
      "flr_share_pf": test_flr_share(1);
      "reset_traffic": test_reset_traffic();
      "recover_rings": test_recover_rings();
      "zeroize_rings": test_zeroize_rings();
      "flr_wb": test_flr_wb();
      "flr_inflight": test_flr_inflight(0);
      "flr_inflight_ats": test_flr_inflight(1);
      "flr_mission": test_flr_mission();
      "wb_queued": test_wb_queued();
      "msix_early": test_msix_early();
      "wb_stuck": test_wb_stuck();
      "flr_queued_drop": test_flr_queued_drop(0);
      "flr_queued_drop_late": test_flr_queued_drop(1);
      "wb_master_off": test_wb_master_off();
      "taken_held": test_taken_held();
      "flr_reads_vf": test_flr_reads(test_name, FLR_READS_VF, KEPT_MIXED, FLR_READS_SPACING);
      "flr_reads_reg":
      test_flr_reads(test_name, FLR_READS_REG_VF, KEPT_REGISTER, FLR_READS_SPACING);
      "flr_reads_pf": test_flr_reads(test_name, 0, KEPT_MIXED, FLR_READS_SPACING);
      "flr_reads_pf_vfs": test_flr_reads(test_name, 0, KEPT_WINDOW, 0, 1);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    finish_test();
  end
endmodule
