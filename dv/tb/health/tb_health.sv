`timescale 1ns / 1ps

`include "health_paths.svh"

// Named after the shared bench so that the fault-injection paths resolve
module tb_top;
  import cm_dv_pkg::*;

  `include "harness.svh"

  `include "cm_health.vh"

  localparam int SRC_ALL = 4'hF;

  typedef struct {
    longint     cycle;
    int         func;
    int         kind;
    bit         hdr_valid;
    bit         overflow;
    bit [127:0] hdr;
  } err_record_t;

  // Translation completions and invalidate requests sent from the bench
  class hl_rx_agent extends cm_host_agent;
    cm_rx_beats queue[$];

    virtual function bit next_rx(output cm_req r);
      r = null;
      if (queue.size() == 0) return 0;
      r = queue.pop_front();
      return 1;
    endfunction
  endclass

  `include "bench_harness.svh"

  hl_rx_agent  rx_agent;
  bit          err_hold;
  int          err_stall_pct;
  int          internal_errors[int];  // func * 8 + type

  err_record_t err_log        [$];
  cm_req       watched        [$];  // completion cycle recorded
  longint      watched_done   [$];

  always @(posedge clk) begin
    foreach (watched[i]) if (watched_done[i] == 0 && watched[i].done) watched_done[i] = vif.cycle;
  end

  function automatic void watch(cm_req r);
    watched.push_back(r);
    watched_done.push_back(0);
  endfunction

  function automatic longint done_cycle(cm_req r);
    foreach (watched[i]) begin
      if (watched[i] == r) return (watched_done[i] == 0 && r.done) ? vif.cycle : watched_done[i];
    end
    return 0;
  endfunction

  // ERROR PORT
  task automatic err_loop();
    forever begin
      @(posedge clk);
      if (!vif.rst_n) begin
        vif.err_ready <= 1'b0;
        continue;
      end
      vif.err_ready <= !err_hold && $urandom_range(99) >= err_stall_pct;
      if (vif.err_valid && vif.err_ready) begin
        err_record_t rec;
        rec.cycle = vif.cycle;
        rec.func = vif.err_func;
        rec.kind = vif.err_type;
        rec.hdr_valid = vif.err_hdr_valid;
        rec.overflow = vif.err_overflow;
        rec.hdr = vif.err_hdr;
        err_log.push_back(rec);
        if (!rec.hdr_valid && !rec.overflow && rec.kind >= CM_ERR_CORR_INT)
          internal_errors[rec.func*8+rec.kind]++;
        ctrl.check_err();
      end
    end
  endtask

  function automatic int count_records(int func, int kind, bit overflow);
    int count = 0;
    foreach (err_log[i])
    if (err_log[i].func == func && err_log[i].kind == kind && err_log[i].overflow == overflow)
      count++;
    return count;
  endfunction

  // REGISTER ACCESS
  // Counters of host traffic are still checked by the models
  task automatic peek_reg(int f, bit [15:0] off, output bit [31:0] value);
    read_own(f, off, value, 1);
  endtask

  task automatic src_stat(int s, bit [15:0] which, output bit [31:0] value);
    peek_reg(0, CM_SRC_STATS + 16'(16 * s) + which, value);
  endtask

  task automatic window_read(int f, int len, output cm_req r);
    guest[f].window_read(len, r);
  endtask

  // MSI-X OF THE PF
  // The PF's table is written like a VF's, through a ring driver used for
  // nothing else
  task automatic pf_msix_on();
    ring[0].program_msix();
    write_reg(0, CM_REGION_MSIX + CM_MSIX_CTRL, 32'h0);
    vif.msix_en[0] = 1'b1;
  endtask

  function automatic int pf_messages(int v);
    return host.msix[0].messages[v];
  endfunction

  // TRAFFIC
  task automatic read_loop(int f, int min_len, int max_len, int max_gap);
    cm_req r;
    while (traffic_on) begin
      window_read(f, $urandom_range(max_len, min_len), r);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
  endtask

  task automatic start_ring(int f, int size_k, int threshold);
    vif.msix_en[f] = 1'b1;
    ring[f].program_msix();
    ring[f].setup(size_k, threshold);
    ring[f].enable();
    fork
      automatic int g = f;
      ring[g].run(64'h7FFF_FFFF_FFFF_FFFF);
    join_none
  endtask

  // SOURCE PATTERNS
  // Called on a falling edge with the source at 100% valid. The noise model
  // draws a sample at each rising edge, so its knobs are set on falling
  // edges. A sample drawn at one edge is on src_bit during the cycle that
  // follows, and that cycle is returned for pattern[mark].
  task automatic drive_samples(int s, bit pattern[$], int mark, output longint mark_cycle);
    foreach (pattern[i]) begin
      noise.source[s].stuck = pattern[i];
      @(negedge clk);
      if (i == mark) mark_cycle = vif.cycle;
    end
    noise.source[s].stuck = -1;
  endtask

  task automatic wait_window_start(int s);
    @(negedge clk);
    while (noise.source[s].samples % CM_WINDOW_SAMPLES != 0) @(negedge clk);
  endtask

  // KNOWN-ANSWER TEST
  // Kept static because the simulator refuses a force inside an automatic task
  task kat_break(bit on);
    if (on) force `CM_PATH_KAT_BREAK = 1'b1;
    else release `CM_PATH_KAT_BREAK;
  endtask

  // RX TLPS OF THE HOST
  function automatic cm_rx_beats xlat_completion(int f, bit [9:0] tag, bit poisoned,
                                                 bit bad_length);
    cm_rx_beats t = new();
    bit [127:0] header = '0;
    t.label = "translation completion";
    t.func = f;
    t.rid = ref_model.rid_of(f);
    header[31:0] = {
      CM_FMT_3DW_D, CM_TYPE_CPL, tag[9], 3'd0, tag[8], 4'd0, poisoned, 2'd0, 2'd0, 10'd2
    };
    header[63:32] = {16'h0000, CM_CPL_SC, 1'b0, 12'd8};
    header[95:64] = {t.rid, tag[7:0], 8'h00};
    t.beats.push_back(header);
    t.beats.push_back({64'd0, 32'h0000_1003, 32'h0000_0001});
    if (bad_length) t.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    return t;
  endfunction

  function automatic cm_rx_beats inval_request(int f, bit [4:0] itag, bit poisoned, bit bad_length);
    cm_rx_beats t = new();
    bit [127:0] header = '0;
    t.label = "invalidate request";
    t.func = f;
    t.rid = 16'h0008;
    header[31:0] = {
      CM_FMT_4DW_D, CM_TYPE_MSG_ID, 1'b0, 3'd0, 1'b0, 4'd0, poisoned, 2'd0, 2'd0, 10'd2
    };
    header[63:32] = {t.rid, 3'd0, itag, CM_MSG_INV_REQ};
    header[95:64] = {ref_model.rid_of(f), 16'h0000};
    t.beats.push_back(header);
    t.beats.push_back({64'd0, 32'h0000_0000, 32'h0040_0000});
    if (bad_length) t.beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    return t;
  endfunction

  // Sends one bench TLP, and expects its error record when err_type is given
  task automatic send_rx(cm_rx_beats t, int err_type);
    if (err_type >= 0) begin
      cm_err_exp x = new();
      x.req = t;
      x.func = t.func;
      x.err_type = err_type;
      x.hdr = t.beats[0];
      ctrl.err_pending.push_back(x);
    end
    rx_agent.queue.push_back(t);
    while (t.arrival == 0) @(posedge clk);
  endtask

  `include "health_tests.svh"

  // MAIN
  initial begin
    // Reset falls after time zero so that it is an edge the design sees
    vif.rst_n = 1'b1;
    #1 vif.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hl_quarantine";
    own_err_loop     = 1;
    own_source_reads = 1;
    build_env(0, "health_expect.txt");
    rx_agent = new();
    ctrl.host_agent = rx_agent;
    ring[0] = new(guest[0], host);
    fork
      err_loop();
    join_none
    $display("test %s", test_name);

    case (test_name)
      "hl_quarantine": test_hl_quarantine();
      "hl_all_failed": test_hl_all_failed();
      "hl_kat": test_hl_kat();
      "hl_errors": test_hl_errors();
      "hl_stats": test_hl_stats();
      "hl_master_off": test_hl_master_off();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    traffic_on = 0;
    foreach (ring[f]) ring[f].running = 0;
    wait_idle(8000);

    // The noise log holds whole windows only, so run on until every window a
    // delivered digest could come from is complete. After a PF recover the
    // design's windows no longer line up with the log's, so the sources run
    // again for this, with the rings off so that nothing new is delivered.
    for (int f = 1; f < CM_NFUNC; f++) if (host.ring[f].enable) guest[f].reg_write(CM_RING_CTRL, 0);
    wait_idle(8000);
    set_sources(SRC_ALL, 100);
    $display("%s: %0d error records", test_name, err_log.size());
    finish_test();
  end
endmodule
