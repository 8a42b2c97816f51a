module tb_atc;

  import cm_atc_model_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ANSWER_DELAY = 2;
  localparam int PULSE_SLACK = 8;  // completion handover to fill pulse
  localparam int REPORT_SLACK = 16;
  localparam int TIMEOUT_SLACK = 24;  // timer start and stop inside the cache
  localparam int INVAL_STALL_MAX = 16;  // RX may hold an invalidate this long
  localparam int FALL_SLACK = 6;  // ATS fall or FLR start against a completion
  localparam int WRITES_MAX = 48;  // numbered writes in flight
  localparam int LOOKUPS_PER_RING = 3;
  localparam int RETRY_SLACK = 400;
  localparam int LOOKUP_KIND_PROBE = 0;
  localparam int LOOKUP_KIND_FINAL = 1;
  localparam int LOOKUP_KIND_PREFETCH = 2;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         rb_valid = 1'b0;
  logic         rb_write = 1'b0;
  logic [ 31:0] rb_wdata = '0;
  logic [  3:0] rb_be = '0;
  logic [  5:0] rb_func = '0;
  logic [ 15:0] rb_addr = '0;
  logic         atc_rb_hit;
  logic [ 31:0] atc_rb_rdata;
  logic [ 32:0] ats_en = '0;
  logic [ 32:0] bus_master_en = '0;
  logic [ 32:0] ctl_flr_busy = '0;
  logic         rxd_atc_valid = 1'b0;
  logic         atc_rxd_ready;
  logic         rxd_atc_sop = 1'b0;
  logic         rxd_atc_eop = 1'b0;
  logic [127:0] rxd_atc_data = '0;
  logic [  5:0] rxd_atc_func = '0;
  logic         dma_atc_lk_valid = 1'b0;
  logic         atc_dma_lk_ready;
  logic [  1:0] dma_atc_lk_kind = '0;
  logic [  5:0] dma_atc_lk_func = '0;
  logic [ 51:0] dma_atc_lk_page = '0;
  logic         atc_dma_an_valid;
  logic         atc_dma_an_hit;
  logic         atc_dma_an_untr;
  logic [ 51:0] atc_dma_an_addr;
  logic [  7:0] atc_dma_an_seq;
  logic [ 32:0] atc_dma_fill;
  logic [ 32:0] atc_dma_clear;
  logic         atc_dma_stop_valid;
  logic [  5:0] atc_dma_stop_func;
  logic [  2:0] atc_dma_stop_cause;
  logic [ 51:0] atc_dma_stop_page;
  logic [ 32:0] dma_atc_ring_on = '0;
  logic [  7:0] dma_atc_oldest = '0;
  logic         atc_txa_req_valid;
  logic         txa_atc_req_ready = 1'b0;
  logic         atc_txa_req_sop;
  logic         atc_txa_req_eop;
  logic [127:0] atc_txa_req_data;
  logic         atc_txa_inv_valid;
  logic         txa_atc_inv_ready = 1'b0;
  logic         atc_txa_inv_sop;
  logic         atc_txa_inv_eop;
  logic [127:0] atc_txa_inv_data;
  logic         txa_atc_req_done = 1'b0;
  logic         txa_atc_req_sent = 1'b0;
  logic [  5:0] txa_atc_req_func = '0;
  logic [  9:0] txa_atc_req_tag = '0;
  logic         atc_ctl_err_valid;
  logic [  5:0] atc_ctl_err_func;
  logic [127:0] atc_ctl_err_hdr;

  cm_atc dut (
      .clk(clk),
      .rst_n(rst_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .atc_rb_hit(atc_rb_hit),
      .atc_rb_rdata(atc_rb_rdata),
      .ats_en(ats_en),
      .bus_master_en(bus_master_en),
      .ctl_flr_busy(ctl_flr_busy),
      .rxd_atc_valid(rxd_atc_valid),
      .atc_rxd_ready(atc_rxd_ready),
      .rxd_atc_sop(rxd_atc_sop),
      .rxd_atc_eop(rxd_atc_eop),
      .rxd_atc_data(rxd_atc_data),
      .rxd_atc_func(rxd_atc_func),
      .dma_atc_lk_valid(dma_atc_lk_valid),
      .atc_dma_lk_ready(atc_dma_lk_ready),
      .dma_atc_lk_kind(dma_atc_lk_kind),
      .dma_atc_lk_func(dma_atc_lk_func),
      .dma_atc_lk_page(dma_atc_lk_page),
      .atc_dma_an_valid(atc_dma_an_valid),
      .atc_dma_an_hit(atc_dma_an_hit),
      .atc_dma_an_untr(atc_dma_an_untr),
      .atc_dma_an_addr(atc_dma_an_addr),
      .atc_dma_an_seq(atc_dma_an_seq),
      .atc_dma_fill(atc_dma_fill),
      .atc_dma_clear(atc_dma_clear),
      .atc_dma_stop_valid(atc_dma_stop_valid),
      .atc_dma_stop_func(atc_dma_stop_func),
      .atc_dma_stop_cause(atc_dma_stop_cause),
      .atc_dma_stop_page(atc_dma_stop_page),
      .dma_atc_ring_on(dma_atc_ring_on),
      .dma_atc_oldest(dma_atc_oldest),
      .atc_txa_req_valid(atc_txa_req_valid),
      .txa_atc_req_ready(txa_atc_req_ready),
      .atc_txa_req_sop(atc_txa_req_sop),
      .atc_txa_req_eop(atc_txa_req_eop),
      .atc_txa_req_data(atc_txa_req_data),
      .atc_txa_inv_valid(atc_txa_inv_valid),
      .txa_atc_inv_ready(txa_atc_inv_ready),
      .atc_txa_inv_sop(atc_txa_inv_sop),
      .atc_txa_inv_eop(atc_txa_inv_eop),
      .atc_txa_inv_data(atc_txa_inv_data),
      .txa_atc_req_done(txa_atc_req_done),
      .txa_atc_req_sent(txa_atc_req_sent),
      .txa_atc_req_func(txa_atc_req_func),
      .txa_atc_req_tag(txa_atc_req_tag),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr)
  );

  // LOCAL RECORDS
  typedef struct {
    bit        write;
    int        func;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0]  be;
    bit        active;
  } rb_op_t;

  typedef struct {
    int     kind;
    int     func;
    page_t  page;
    longint accepted;
    bit     from_ring;
  } lookup_t;

  typedef struct {
    int     func;
    page_t  page;
    longint due;
    int     held;  // slots held at the miss
  } expect_req_t;

  typedef struct {
    int         func;
    bit [127:0] hdr;
    longint     due;
    bit         optional;
  } expect_err_t;

  typedef struct {
    int     func;
    page_t  page;
    int     cause;
    longint due;
  } expect_stop_t;

  // A translation request on the TX arbiter, which sends it a few cycles
  // after it takes it, or drops it if its function loses bus mastering or ATS
  // enable or enters FLR meanwhile
  typedef struct {
    bit [127:0] data;
    atc_req     req;
    longint     due;
    bit         lost;
  } held_req_t;

  // TEST SETTINGS
  string test;
  int cycles_max;
  int watchdog;
  int timeout_cycles;
  int req_ready_pct;
  int inv_ready_pct;
  int rx_beat_pct;
  int lookup_pct;
  int retire_min;
  int retire_max;
  int lat_min;
  int lat_max;
  int long_pct;
  int answer_pct[6];  // OK, W clear, UR, CA, none, late
  int s_pct;
  int u_pct;
  int pass_pct;
  int event_gap;
  bit with_resets;
  bit random_events;
  bit hold_inv_ready;
  bit hold_req_ready;

  // STATE OF THE BENCH
  longint cycle;
  bit generating;
  bit [15:0] rid_table[CM_NFUNC];
  bit [15:0] agent_id[CM_NFUNC];
  int errors;

  // sideband as driven, and the values the DUT saw
  bit [32:0] ats_want;
  bit [32:0] bm_want;
  bit [32:0] flr_want;
  bit [32:0] ats_seen[4];  // [0] is the cycle that just ended
  bit [32:0] bm_seen[4];
  longint ats_fall_at[CM_NFUNC];
  longint flr_at[CM_NFUNC];
  int ats_epoch[CM_NFUNC];
  int flr_epoch[CM_NFUNC];

  // register bus
  rb_op_t rb_queue[$];
  rb_op_t rb_pipe[2];

  // lookups
  lookup_t lk_raw[$];
  lookup_t lk_cur;
  bit lk_busy;
  lookup_t lk_flight[$];
  bit looked_up[key_t];
  int lk_rr;

  // ring engine
  bit ring_enabled[CM_NFUNC];
  page_t ring_base[CM_NFUNC];
  int ring_pages[CM_NFUNC];
  longint ring_prod[CM_NFUNC];
  bit ring_need_probe[CM_NFUNC];
  bit ring_wait_pulse[CM_NFUNC];
  bit ring_ok[CM_NFUNC];
  bit ring_prefetch[CM_NFUNC];
  page_t ring_prefetch_page[CM_NFUNC];
  int ring_flight[CM_NFUNC];
  longint ring_restart_at[CM_NFUNC];
  bit ring_auto[CM_NFUNC];  // restart after stops and FLR
  int ring_prefetches[CM_NFUNC];
  int ring_probe_misses[CM_NFUNC];
  int ring_final_misses[CM_NFUNC];
  int ring_requests[CM_NFUNC];
  longint ring_entries[CM_NFUNC];

  // numbered writes
  atc_write writes[$];
  longint write_next;
  longint retired_total;

  // RX stream
  atc_tlp rx_queue[$];
  atc_tlp rx_cur;
  int rx_beat;
  int rx_stall;
  longint rx_index;

  // completion kept for a sweep's start cycle
  atc_tlp sweep_cpl;
  int sweep_cpl_func = -1;
  int sweep_landed;  // handed over in the cycle of a sweep's clear

  // host agent
  atc_host_map host;
  atc_tlp answers[$];
  longint answer_at[$];
  int forced_answer[key_t][$];
  int forced_latency[key_t][$];
  atc_inval invals[$];
  bit itag_busy[CM_NFUNC][CM_NITAG];
  int invals_open;
  int invals_open_max;

  // cache model
  atc_req slot_req[CM_ATC_SLOTS];
  int slot_gen[CM_ATC_SLOTS];
  bit slot_used[CM_ATC_SLOTS];
  atc_req reqs[$];
  atc_xlat xlats[$];
  int fault_state[CM_NFUNC];
  int fault_kind[CM_NFUNC];
  longint fault_edge[CM_NFUNC];
  expect_req_t exp_retry[$];
  expect_req_t exp_miss[$];
  expect_err_t exp_err[$];
  expect_stop_t exp_stop[$];
  longint exp_fill[CM_NFUNC][$];
  longint maybe_fill[CM_NFUNC][$];
  longint clear_cause_until[CM_NFUNC];
  bit req_prev_valid;
  bit [127:0] req_prev_data;
  held_req_t on_txa[$];
  held_req_t txa_dropped[$];  // requests the arbiter dropped, for tests that answer them
  longint txa_last_due;
  bit inv_prev_valid;
  bit [127:0] inv_prev_data;

  // counters of the model: exact, or a range where the specification leaves
  // the timing open
  longint c_reqs;
  longint c_misses;
  longint c_faults_min;
  longint c_faults_max;
  longint c_invals;
  longint c_unexp_min;
  longint c_unexp_max;

  // bench bookkeeping
  int dead_below[key_t];
  longint last_cpl_at[key_t];
  longint last_req_at[key_t];
  longint clear_due[CM_NFUNC];
  int agent_faulting[CM_NFUNC];
  bit answer_hold;
  atc_tlp held[$];
  int retry_delay_max;
  bit release_pending;
  longint rb_serial;
  bit [31:0] rb_result[longint];
  bit rb_hit_result[longint];
  longint rb_serial_q[$];
  longint rb_pipe_serial[2];
  longint inval_total;
  longint last_timeout_at[CM_NFUNC];
  longint last_miss_at[CM_NFUNC];
  bit rx_busy;

  // RESULTS
  int n_answers;
  int n_hits;
  int n_final_hits;
  int n_reqs;
  int n_cpls;
  int n_unexp;
  int n_reports;
  int n_stale;
  int n_faults;
  int n_stops;
  int n_inv_cpls;
  int n_drain_checks;
  int n_dead_checks;
  int n_resets;
  int n_slot_reuse;
  int n_late;
  int n_invals;
  int n_req_drops;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int pick(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic bit ats_low_through(int func, int from, int to);
    for (int i = from; i <= to; i++) if (ats_seen[i][func]) return 0;
    return 1;
  endfunction

  function automatic bit ats_high_through(int func, int from, int to);
    for (int i = from; i <= to; i++) if (!ats_seen[i][func]) return 0;
    return 1;
  endfunction

  function automatic bit bm_high_through(int func, int from, int to);
    for (int i = from; i <= to; i++) if (!bm_seen[i][func]) return 0;
    return 1;
  endfunction

  function automatic page_t ring_page(int func, longint entry);
    return ring_base[func] + page_t'((entry / CM_PAGE_ENTRIES) % ring_pages[func]);
  endfunction

  // CACHE MODEL: REQUESTS
  function automatic atc_req find_awaiting(int func, page_t page);
    foreach (reqs[i]) begin
      if (reqs[i].func == func && reqs[i].page == page && reqs[i].state <= REQ_STALE)
        return reqs[i];
    end
    return null;
  endfunction

  function automatic void stale_function(int func, bit all_pages, page_t base, int log2, longint at,
                                         bit definite);
    foreach (reqs[i]) begin
      if (reqs[i].func != func || reqs[i].state > REQ_STALE) continue;
      if (!all_pages && !in_range(reqs[i].page, base, log2)) continue;
      if (definite && reqs[i].sent < at - 2) reqs[i].state = REQ_STALE;
      else if (reqs[i].state == REQ_LIVE) reqs[i].state = REQ_MAYBE_STALE;
    end
  endfunction

  function automatic void cancel_expectations(int func);
    for (int i = exp_retry.size() - 1; i >= 0; i--) begin
      if (exp_retry[i].func == func) exp_retry.delete(i);
    end
    for (int i = exp_miss.size() - 1; i >= 0; i--) begin
      if (exp_miss[i].func == func) exp_miss.delete(i);
    end
  endfunction

  function automatic void fault_event(atc_req r, int cause, bit definite);
    int f = r.func;
    if (!definite || fault_state[f] == FC_UNKNOWN) begin
      c_faults_max++;
      if (definite) c_faults_min++;
      fault_state[f] = FC_UNKNOWN;
      fault_edge[f]  = cycle;
      return;
    end
    n_faults++;
    c_faults_min++;
    c_faults_max++;
    fault_edge[f] = cycle;
    if (fault_state[f] == FC_NONE) begin
      fault_state[f] = FC_ONE;
      fault_kind[f]  = cause;
      if (bm_high_through(f, 0, 3)) begin
        exp_retry.push_back('{func: f, page: r.page, held: 0,
                            due: cycle + 2 * timeout_cycles + RETRY_SLACK});
      end
    end else begin
      exp_stop.push_back('{func: f, page: r.page, cause: (cause == fault_kind[f]) ? cause : 7,
                         due: cycle + REPORT_SLACK});
      fault_state[f] = FC_UNKNOWN;
    end
  endfunction

  // CACHE MODEL: TRANSLATIONS
  function automatic atc_xlat hit_source(int func, page_t page, page_t addr, bit untr,
                                         longint accepted, output bit dead_only);
    atc_xlat found = null;
    dead_only = 0;
    foreach (xlats[i]) begin
      if (xlats[i].func != func || xlats[i].page != page) continue;
      if (xlats[i].addr != addr || xlats[i].untr != untr) continue;
      if (xlats[i].dead && xlats[i].dead_at < accepted) begin
        if (found == null) dead_only = 1;
        continue;
      end
      found = xlats[i];
      dead_only = 0;
    end
    return found;
  endfunction

  function automatic void kill_function(int func, longint at);
    foreach (xlats[i]) begin
      if (xlats[i].func == func && !xlats[i].dead) begin
        xlats[i].dead = 1;
        xlats[i].dead_at = at;
      end
    end
  endfunction

  function automatic void prune_xlats();
    for (int i = xlats.size() - 1; i >= 0; i--) begin
      if (xlats[i].dead && xlats[i].dead_at < cycle - 4 * timeout_cycles) begin
        bit used = 0;
        foreach (writes[w]) if (writes[w].xlat == xlats[i]) used = 1;
        if (!used) xlats.delete(i);
      end
    end
  endfunction

  // RESET OF THE MODELS
  function automatic void clear_models();
    rb_pipe[0].active = 0;
    rb_pipe[1].active = 0;
    lk_busy = 0;
    lk_flight.delete();
    lk_raw.delete();
    looked_up.delete();
    writes.delete();
    write_next = 0;
    retired_total = 0;
    rx_queue.delete();
    rx_cur   = null;
    rx_beat  = 0;
    rx_stall = 0;
    answers.delete();
    answer_at.delete();
    invals.delete();
    invals_open = 0;
    reqs.delete();
    xlats.delete();
    exp_retry.delete();
    exp_miss.delete();
    exp_err.delete();
    exp_stop.delete();
    host.clear();
    dead_below.delete();
    last_cpl_at.delete();
    last_req_at.delete();
    forced_answer.delete();
    forced_latency.delete();
    held.delete();
    on_txa.delete();
    txa_dropped.delete();
    txa_last_due = 0;
    req_prev_valid = 0;
    inv_prev_valid = 0;
    for (int s = 0; s < CM_ATC_SLOTS; s++) begin
      slot_req[s]  = null;
      slot_used[s] = 0;
    end
    for (int f = 0; f < CM_NFUNC; f++) begin
      fault_state[f] = FC_NONE;
      exp_fill[f].delete();
      maybe_fill[f].delete();
      clear_cause_until[f] = 0;
      clear_due[f] = 0;
      ats_fall_at[f] = 0;
      flr_at[f] = 0;
      agent_faulting[f] = 0;
      for (int t = 0; t < CM_NITAG; t++) itag_busy[f][t] = 0;
      ring_flight[f] = 0;
      ring_prefetch[f] = 0;
      ring_need_probe[f] = 1;
      ring_wait_pulse[f] = 0;
      ring_ok[f] = 0;
    end
    c_reqs = 0;
    c_misses = 0;
    c_faults_min = 0;
    c_faults_max = 0;
    c_invals = 0;
    c_unexp_min = 0;
    c_unexp_max = 0;
  endfunction

  // SWEEP-ALIGNED COMPLETION
  // The cache hands a completion over one cycle after its last beat and
  // clears a sweep's function one cycle after the sweep starts, so the last
  // beat goes in the start cycle. A completion handed over with the clear
  // finds its request stale, as one a cycle later does.
  always @(negedge clk) begin
    if (rst_n && rx_cur != null && rx_cur == sweep_cpl && !rx_busy &&
        rx_beat == rx_cur.beats.size() - 1 && dut.u_inval.start_sweep) begin
      rx_busy = 1;
      rx_cur.req.state = REQ_STALE;
      rxd_atc_valid <= 1'b1;
      rxd_atc_sop <= rx_beat == 0;
      rxd_atc_eop <= 1'b1;
      rxd_atc_data <= rx_cur.beats[rx_beat];
      rxd_atc_func <= 6'(rx_cur.func);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_slots.cpl_valid && dut.u_slots.cpl_func == 6'(sweep_cpl_func) &&
        dut.u_inval.state_q == 3'd1 && !dut.u_inval.inv_valid)
      sweep_landed++;
  end

  `include "atc_monitors.svh"
  `include "atc_agent.svh"
  `include "atc_tests.svh"

endmodule
