// COMMON
int wraps_done;

function automatic cm_xlat_req pending_request(int f, bit next_only);
  foreach (agent.pending[i]) begin
    cm_xlat_req r = agent.pending[i];
    if (r.func != f) continue;
    if (next_only && r.page == agent.ring_page(f, host.ring[f].entries)) continue;
    return r;
  end
  return null;
endfunction

task automatic wait_request_after(int f, xlat_page_t page, longint since, int timeout, string what);
  longint start = vif.cycle;
  bit [63:0] k = agent.key(f, page);
  while (!(agent.requested_at.exists(
      k
  ) && agent.requested_at[k] > since) && vif.cycle < start + timeout)
    @(posedge clk);
  check(agent.requested_at.exists(k) && agent.requested_at[k] > since, $sformatf(
        "%s: VF %0d page %h not requested again within %0d cycles", what, f, page, timeout));
endtask

// ATS_BASIC
// One ring of 8 pages with translations, prefetch and a few invalidates
task automatic test_ats_basic();
  int f = 3;
  longint stop;
  longint writes;
  ring_credits();
  boot(16'h0100);
  agent.latency_min = 20;
  agent.latency_max = 400;
  agent.s_pct = 30;
  agent.u_pct = 3;
  agent.strict_prefetch = 1;
  wait_healthy(20000);
  ats_ring(f, 9, 16);
  traffic_on = 1;
  stop = vif.cycle + 200000;
  fork
    register_loop(f, 400);
    ring[f].run(stop);
  join_none

  // A plain invalidate of the next page, then a remap of the ring's block
  wait_entries(f, 40, 60000, "first page");
  void'(agent.invalidate(f, agent.ring_page(f, host.ring[f].entries + 64), 0, 0, 0));
  wait_entries(f, 100, 60000, "second page");
  writes = agent.translated_writes;
  void'(agent.invalidate(f, agent.ring_page(f, host.ring[f].entries), 4, 1, 0));
  wait_invals(f, 20000, "remap of the ring's block");
  wait_entries(f, host.ring[f].entries + 8, 20000, "after the remap");
  agent.inval_gap = 6000;
  while (vif.cycle < stop) @(posedge clk);

  quiesce(30000);
  wait_invals(f, 20000, "ats_basic");
  $display("ats_basic: %0d entries, %0d crossings, %0d prefetched, %0d requests of the VF",
           host.ring[f].entries, agent.crossings, agent.crossings_prefetched, agent.requests_of[f]);
  check(agent.translated_writes >= 200, $sformatf(
        "ats_basic: %0d translated writes", agent.translated_writes));
  check(agent.crossings >= 4, $sformatf("ats_basic: %0d page crossings", agent.crossings));
  check(
      2 * agent.crossings_prefetched >= agent.crossings, $sformatf(
      "ats_basic: %0d of %0d page crossings prefetched", agent.crossings_prefetched, agent.crossings
      ));
  check(agent.requests_of[f] <= agent.crossings + 2 + 2 * agent.invals_sent, $sformatf(
        "ats_basic: %0d requests for %0d crossings and %0d invalidates",
        agent.requests_of[f],
        agent.crossings,
        agent.invals_sent
        ));
  check(agent.inval_cpls == agent.invals_sent, $sformatf(
        "ats_basic: %0d invalidates, %0d completions", agent.invals_sent, agent.inval_cpls));
  ring_counters(f);
  atc_counters(0);
endtask

// ATS_CROSS
// The host answers a request, moves the page and invalidates it. The
// invalidate passes the completion in most rounds.
task automatic test_ats_cross();
  int f = 5;
  int delays[6] = '{0, 0, 0, 3, 0, 12};  // cycles between the invalidate and the completion
  ring_credits();
  boot(16'h0200);
  agent.latency_min = 300;
  agent.latency_max = 600;
  agent.s_pct = 0;
  wait_healthy(20000);
  ats_ring(f, 8, 8);
  fork
    ring[f].run(vif.cycle + 1000000);
  join_none

  for (int round = 0; round < 6; round++) begin
    cm_xlat_req r = null;
    cm_xlat_inval inv;
    longint start = vif.cycle;
    while (r == null && vif.cycle < start + 80000) begin
      @(posedge clk);
      r = pending_request(f, round % 3 != 2);
    end
    check(r != null, $sformatf("ats_cross: round %0d saw no request", round));
    if (r == null) break;

    // The completion is built from the old map and held at the host
    agent.hold_answers = 1;
    while (!r.delivered) @(posedge clk);
    inv = agent.invalidate(f, r.page, 4, 1, round % 3 != 1);
    repeat (delays[round]) @(posedge clk);
    if (round % 3 == 1) begin
      agent.rx_queue.push_front(agent.held.pop_front());
      agent.release_held();
    end else agent.release_held();
    agent.hold_answers = 0;
    $display("ats_cross: round %0d page %h tag %h, invalidate %s the completion", round, r.page,
             r.tag, round % 3 != 1 ? "ahead of" : "behind");
    wait_request_after(f, r.page, inv.created, 80000, $sformatf("ats_cross round %0d", round));
    wait_invals(f, 20000, $sformatf("ats_cross round %0d", round));
    wait_entries(f, host.ring[f].entries + 16, 40000, $sformatf("ats_cross round %0d", round));
  end

  quiesce(30000);
  check(agent.remaps >= 6, $sformatf("ats_cross: %0d remaps", agent.remaps));
  check(agent.translated_writes >= 100, $sformatf(
        "ats_cross: %0d translated writes", agent.translated_writes));
  ring_counters(f);
  atc_counters(0);
endtask

// ATS_WRAP_FAULT
// Each ring of two pages loses its base page before the wrap, and the
// prefetch at mid-ring gets two faults
task automatic test_ats_wrap_fault();
  int funcs[5] = '{2, 4, 6, 8, 10};
  bit [2:0] causes[5] = '{
      CM_CAUSE_XLAT_W,
      CM_CAUSE_XLAT_UR,
      CM_CAUSE_XLAT_CA,
      CM_CAUSE_XLAT_TIMEOUT,
      CM_CAUSE_XLAT_TIMEOUT
  };
  xlat_answer_e first[5] = '{XLAT_WCLEAR, XLAT_UR, XLAT_CA, XLAT_NONE, XLAT_WCLEAR};
  xlat_answer_e second[5] = '{XLAT_WCLEAR, XLAT_UR, XLAT_CA, XLAT_NONE, XLAT_CA};
  ring_credits();
  boot(16'h0300);
  agent.latency_min = 20;
  agent.latency_max = 500;
  agent.s_pct = 20;
  wait_healthy(20000);
  set_timeout(100);
  foreach (funcs[i]) ats_ring(funcs[i], 7, 8);
  wraps_done = 0;
  foreach (funcs[i]) begin
    automatic int v = i;
    fork
      wrap_fault(funcs[v], first[v], second[v], causes[v]);
      ring[funcs[v]].run(vif.cycle + 1000000);
    join_none
  end
  while (wraps_done < 5) @(posedge clk);
  quiesce(30000);
  foreach (funcs[i]) ring_counters(funcs[i]);
  atc_counters(10);
endtask

// A fault answer is retried within 64 cycles of its arrival, and a request
// left unanswered after ATC_TIMEOUT cycles
task automatic retry_timing(int f, xlat_page_t page, longint since, string what);
  cm_xlat_req tries[$];
  longint gap;
  foreach (agent.history[i])
    if (agent.history[i].func == f && agent.history[i].page == page && agent.history[i].sent > since)
      tries.push_back(agent.history[i]);
  if (tries.size() < 2) return;
  if (tries[0].answer == XLAT_NONE) begin
    gap = tries[1].sent - tries[0].sent;
    check(gap >= agent.timeout - 64 && gap <= agent.timeout + 64, $sformatf(
          "%s: retry %0d cycles after an unanswered request, timeout %0d", what, gap, agent.timeout
          ));
  end else begin
    gap = tries[1].sent - tries[0].due;
    check(gap <= 64, $sformatf("%s: retry %0d cycles after the fault answer", what, gap));
  end
  $display("%s: retry %0d cycles after the first answer or its timeout", what, gap);
endtask

task automatic wrap_fault(int f, xlat_answer_e first, xlat_answer_e second, bit [2:0] cause);
  bit [31:0] value;
  bit [63:0] fault;
  xlat_page_t base = ring[f].base[63:12];
  int earlier;
  longint mark;
  string what = $sformatf("ats_wrap_fault VF %0d cause %0d", f, cause);

  // Base page dropped while the ring is early in its second page
  wait_entries(f, 66, 400000, what);
  check(host.ring[f].entries < 64 + 16, $sformatf(
        "%s: ring already at entry %0d", what, host.ring[f].entries));
  mark = vif.cycle;
  earlier = agent.requests_for[agent.key(f, base)];
  agent.force_answer(f, first, -1, 0, base);
  agent.force_answer(f, second, -1, 0, base);
  void'(agent.invalidate(f, base, 0, 0, 0));

  wait_messages(f, CM_VEC_RING_ERR, 1, 200000, what);
  ring[f].running = 0;
  retry_timing(f, base, mark, what);
  read_reg(f, CM_RING_STATUS, value);
  check(value == {28'd0, cause, 1'b0}, $sformatf(
        "%s: RING_STATUS %h, expected cause %0d", what, value, cause));
  read_reg(f, CM_RING_FAULT_LO, value);
  fault[31:0] = value;
  read_reg(f, CM_RING_FAULT_HI, value);
  fault[63:32] = value;
  check(fault == ring[f].base, $sformatf(
        "%s: RING_FAULT %h, expected the base page %h", what, fault, ring[f].base));
  check(agent.requests_for[agent.key(f, base)] == earlier + 2, $sformatf(
        "%s: %0d requests for the base page after the invalidate, expected the first and one retry",
        what,
        agent.requests_for[agent.key(
            f, base
        )] - earlier
        ));
  check(host.ring[f].status_wb_seen, $sformatf("%s: no status write-back", what));
  wraps_done++;
endtask

// POSTED CREDITS HELD
// Posted credits taken while the hold is on come back only at its release
bit posted_held;

task automatic hold_posted_loop();
  forever begin
    @(posedge clk);
    if (!posted_held) continue;
    foreach (ctrl.returns[i])
    if (ctrl.returns[i].kind <= CRED_PD) ctrl.returns[i].due = vif.cycle + 1000000;
  end
endtask

// Header credits run out first, so that a message without data is held too
task automatic wait_posted_blocked(string what);
  longint start = vif.cycle;
  while (ctrl.fits(CRED_PH, 1) && vif.cycle < start + 40000) @(posedge clk);
  check(!ctrl.fits(CRED_PH, 1), $sformatf("%s: posted header credits never ran out", what));
endtask

function automatic void release_posted();
  posted_held = 0;
  foreach (ctrl.returns[i])
  if (ctrl.returns[i].kind <= CRED_PD) ctrl.returns[i].due = vif.cycle + $urandom_range(40, 4);
endfunction

// ATS_DR1
// A numbered write waits behind held credits while an invalidate drains, and
// is then dropped by FLR, ring disable or bus mastering off
task automatic test_ats_dr1();
  int funcs[3] = '{2, 4, 6};
  string actions[3] = '{"FLR", "ring disable", "bus mastering off"};
  bit [31:0] value;
  longint drops = 0;
  ring_credits();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 256;
  boot(16'h0400);
  agent.latency_min = 20;
  agent.latency_max = 300;
  fork
    hold_posted_loop();
  join_none
  wait_healthy(20000);
  foreach (funcs[i]) begin
    automatic int f = funcs[i];
    ats_ring(f, 8, 8);
    fork
      ring[f].run(vif.cycle + 1000000);
    join_none
  end

  for (int phase = 0; phase < 3; phase++) begin
    int f = funcs[phase];
    string what = $sformatf("ats_dr1 %s", actions[phase]);
    cm_xlat_inval inv;
    wait_entries(f, host.ring[f].entries + 8, 80000, what);
    posted_held = 1;
    wait_posted_blocked(what);
    repeat (2000) @(posedge clk);
    inv = agent.invalidate(f, agent.ring_page(f, host.ring[f].entries), 4, 1, 0);
    repeat (300) @(posedge clk);
    check(agent.outstanding_invals(f) == 1, $sformatf(
          "%s: invalidate completion sent with posted credits held", what));
    case (phase)
      0: begin
        ring[f].running = 0;
        fork
          flr(f);
          begin
            repeat (300) @(posedge clk);
            release_posted();
          end
        join
      end
      1: begin
        ring[f].disable_ring();
        repeat (300) @(posedge clk);
        release_posted();
      end
      default: begin
        vif.bus_master_en[f] = 1'b0;
        repeat (300) @(posedge clk);
        release_posted();
      end
    endcase
    wait_invals(f, 20000, what);
    if (phase == 2) begin
      repeat (host.grace + 100) @(posedge clk);
      vif.bus_master_en[f] = 1'b1;
    end
    read_reg(f, CM_RING_DISCARDS, value);
    $display("%s: invalidate completed, RING_DISCARDS %0d", what, value);
    if (phase > 0) drops += value;
  end

  // FLR clears its own count, so only the other two are summed
  check(drops >= 1, "ats_dr1: no ring write was dropped while an invalidate drained");

  // The disabled ring starts again, so the bench ends with every ring in use
  ring[4].setup(8, 8);
  ring[4].enable();
  fork
    ring[4].run(vif.cycle + 1000000);
  join_none
  wait_entries(4, host.ring[4].entries + 8, 80000, "ats_dr1 after the disable");
  wait_entries(6, host.ring[6].entries + 8, 80000, "ats_dr1 after bus mastering returned");
  quiesce(30000);
  atc_counters(0);
endtask

// ATS_DR2
// Late answers after a timeout of 1,024 cycles, while other rings reuse slots
task automatic test_ats_dr2();
  int f = 3;
  int others[4] = '{5, 7, 9, 11};
  bit [31:0] value;
  ring_credits();
  boot(16'h0500);
  agent.latency_min = 20;
  agent.latency_max = 400;
  agent.remap_pct   = 0;
  wait_healthy(20000);
  set_timeout(1024);
  ats_ring(f, 8, 8);
  fork
    ring[f].run(vif.cycle + 1000000);
  join_none
  foreach (others[i]) begin
    automatic int g = others[i];
    ats_ring(g, 8, 8);
    fork
      ring[g].run(vif.cycle + 1000000);
    join_none
  end
  agent.inval_mask[f] = 0;
  agent.inval_gap = 1000;

  for (int n = 0; n < 4; n++) begin
    wait_entries(f, host.ring[f].entries + 4, 60000, "ats_dr2");
    agent.force_answer(f, XLAT_LATE, 2 * 1024 + 300 + 150 * n);
    void'(agent.invalidate(f, agent.ring_page(f, host.ring[f].entries), 0, 0, 0));
    repeat (4000) @(posedge clk);
  end
  wait_entries(f, host.ring[f].entries + 8, 60000, "ats_dr2 at the end");
  quiesce(30000);
  $display("ats_dr2: %0d slots reused under a late answer, %0d records taken", agent.late_reuses,
           agent.errors_taken);
  check(agent.late_reuses >= 1, "ats_dr2: no slot was reused while a late answer was due");
  check(agent.errors_taken == 4, $sformatf(
        "ats_dr2: %0d unexpected-completion records for 4 late answers", agent.errors_taken));
  read_reg(0, CM_ATC_UNEXP, value);
  check(value >= 4, $sformatf("ats_dr2: ATC_UNEXP %0d after 4 late answers", value));
  atc_counters(4);
endtask

// ATS_DR10
// Every VF ring on 4 pages, whose current and next pages fill the cache
task automatic test_ats_dr10();
  longint stop;
  int repeated = 0;
  int rings_past = 0;
  ring_credits();
  boot(16'h0600);
  agent.latency_min = 20;
  agent.latency_max = 600;
  for (int s = 0; s < CM_NSRC; s++) begin
    noise.source[s].valid_pct = 100;
    noise.source[s].burst_permille = 0;
  end
  wait_healthy(20000);
  for (int f = 1; f <= CM_NVF; f++) begin
    ring[f].gap_min = 50;
    ring[f].gap_max = 300;
    ring[f].setup(8, 0);
    vif.ats_en[f] = 1'b1;
  end
  // Every ring must pass entry 96, where the prefetch of its third page
  // needs an entry that only the ring's own first page can give
  stop = vif.cycle + 2100000;
  for (int f = 1; f <= CM_NVF; f++) begin
    automatic int g = f;
    ring[g].enable();
    fork
      ring[g].run(stop);
    join_none
  end
  while (vif.cycle < stop) @(posedge clk);
  quiesce(30000);

  foreach (agent.requests_for[k]) if (agent.requests_for[k] > 1) repeated++;
  for (int f = 1; f <= CM_NVF; f++) if (host.ring[f].entries > 100) rings_past++;
  $display(
      "ats_dr10: %0d requests, %0d page crossings, %0d pages asked more than once, %0d rings past their first page",
      agent.requests_seen, agent.crossings, repeated, rings_past);
  check(rings_past == CM_NVF, $sformatf("ats_dr10: %0d rings past entry 100", rings_past));
  check(repeated == 0, $sformatf("ats_dr10: %0d pages requested more than once", repeated));
  check(agent.requests_seen <= CM_NVF + agent.crossings + CM_NVF, $sformatf(
        "ats_dr10: %0d requests for %0d rings and %0d crossings",
        agent.requests_seen,
        CM_NVF,
        agent.crossings
        ));
  atc_counters(0);
endtask

// ATS_R2
// ATS enable falls, the host moves the ring's pages, and ATS returns
task automatic test_ats_r2();
  int f = 4;
  ring_credits();
  boot(16'h0700);
  agent.latency_min = 20;
  agent.latency_max = 600;
  wait_healthy(20000);
  ats_ring(f, 9, 8);
  fork
    register_loop(f, 600);
    ring[f].run(vif.cycle + 1000000);
  join_none
  traffic_on = 1;
  for (int round = 0; round < 3; round++) begin
    longint back;
    xlat_page_t page;
    wait_entries(f, host.ring[f].entries + 24, 60000, "ats_r2");
    vif.ats_en[f] = 1'b0;
    page = agent.ring_page(f, host.ring[f].entries);
    agent.remap_silent(f, page);
    wait_entries(f, host.ring[f].entries + 2, 30000, "ats_r2 with ATS off");
    repeat (agent.grace + 100) @(posedge clk);
    vif.ats_en[f] = 1'b1;
    back = vif.cycle;
    wait_request_after(f, agent.ring_page(f, host.ring[f].entries), back, 30000, "ats_r2");
    wait_entries(f, host.ring[f].entries + 8, 30000, "ats_r2 after ATS returned");
    $display("ats_r2: round %0d remapped block of page %h", round, page);
  end
  quiesce(30000);
  check(agent.untranslated_entries >= 6, $sformatf(
        "ats_r2: %0d entries written with ATS off", agent.untranslated_entries));
  ring_counters(f);
  atc_counters(0);
endtask

// ATS_R4
// Thirteen invalidates against a queue of 4 while posted credits are held
task automatic test_ats_r4();
  int funcs[2] = '{5, 6};
  bit [31:0] value;
  ring_credits();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 256;
  boot(16'h0800);
  agent.latency_min = 20;
  agent.latency_max = 300;
  fork
    hold_posted_loop();
  join_none
  wait_healthy(20000);
  foreach (funcs[i]) begin
    automatic int f = funcs[i];
    ats_ring(f, 8, 8);
    fork
      ring[f].run(vif.cycle + 1000000);
    join_none
  end
  wait_entries(5, 8, 60000, "ats_r4");
  wait_entries(6, 8, 60000, "ats_r4");

  for (int round = 0; round < 2; round++) begin
    xlat_page_t page6 = agent.ring_page(6, host.ring[6].entries);
    longint start;
    int opened;

    // In the second round VF 6 has a request open through its sweep, and
    // the answer, built from the old map, arrives after the sweep began
    if (round == 1) begin
      agent.hold_answers = 1;
      void'(agent.invalidate(6, page6, 0, 0, 0));
      start = vif.cycle;
      while (agent.held.size() == 0 && vif.cycle < start + 20000) @(posedge clk);
      check(agent.held.size() > 0, "ats_r4: VF 6 asked for no page after its invalidate");
    end
    opened = agent.outstanding_invals();
    posted_held = 1;
    wait_posted_blocked("ats_r4");
    repeat (2000) @(posedge clk);
    for (int n = 0; n < 13; n++) begin
      int f = n < 10 ? 5 : 6;
      xlat_page_t page = agent.ring_page(f, host.ring[f].entries + 64 * (n % 4));
      void'(agent.invalidate(f, page, n % 5 == 0 ? 4 : 0, n % 5 == 0, 0));
    end
    while (agent.rx_queue.size() > 0) @(posedge clk);
    repeat (2000) @(posedge clk);
    check(agent.outstanding_invals() == opened + 13, $sformatf(
          "ats_r4: %0d of %0d invalidates open with posted credits held",
          agent.outstanding_invals(),
          opened + 13
          ));
    start = vif.cycle;
    if (round == 1) begin
      agent.release_held();
      agent.hold_answers = 0;
    end
    release_posted();
    if (round == 1) wait_request_after(6, page6, start, 20000, "ats_r4 after the sweep");
    wait_invals(5, 20000, "ats_r4");
    wait_invals(6, 20000, "ats_r4");
    wait_entries(5, host.ring[5].entries + 8, 60000, "ats_r4 after the release");
  end
  quiesce(30000);
  read_reg(0, CM_ATC_SWEEPS, value);
  $display("ats_r4: ATC_SWEEPS %0d, rx stall max %0d", value, ctrl.rx_stall_max);
  check(value >= 2, $sformatf("ats_r4: ATC_SWEEPS %0d after two overflowing bursts", value));
  atc_counters(0);
endtask

// ATS_THROUGHPUT
// Every VF ring-fed with translations 2,000 cycles away
task automatic test_ats_throughput();
  longint window = 200000;
  longint start;
  longint stop;
  longint total = 0;
  bit [31:0] misses;
  real bits_per_cycle;
  set_sideband(1, CM_NVF, 16'h3000, 16'h0004, 16'h0001);
  for (int s = 0; s < CM_NSRC; s++) begin
    noise.source[s].valid_pct = 100;
    noise.source[s].burst_permille = 0;
  end
  ctrl.tx_ready_pct = 95;
  agent.latency_min = 2000;
  agent.latency_max = 2000;
  agent.margin = 0;
  start_env();
  apply_reset(20);
  start = vif.cycle - 1;
  stop  = start + window;
  for (int f = 1; f <= CM_NVF; f++) begin
    ring[f].gap_min = 50;
    ring[f].gap_max = 300;
    ring[f].setup(10, 0);
    vif.ats_en[f] = 1'b1;
  end
  for (int f = 1; f <= CM_NVF; f++) begin
    automatic int g = f;
    ring[g].enable();
    fork
      ring[g].run(stop);
    join_none
  end
  while (vif.cycle < stop) @(posedge clk);

  foreach (host.log[i]) begin
    cm_host_write w = host.log[i];
    if (w.kind == HOST_ENTRY && w.cycle >= start && w.cycle < stop) total += 64;
  end
  bits_per_cycle = 8.0 * total / window;
  $display("ats_throughput: %0d bytes in %0d cycles from reset, %0.4f bits per cycle (target 0.95)",
           total, window, bits_per_cycle);
  check(bits_per_cycle >= 0.95, $sformatf(
        "ats_throughput: %0.4f bits per cycle, below 0.95", bits_per_cycle));
  check(agent.translated_writes > 0, "ats_throughput: no translated write");
  quiesce(30000);
  read_reg(0, CM_ATC_MISSES, misses);
  $display("ats_throughput: ATC_REQS %0d, ATC_MISSES %0d, %0d translated writes",
           agent.requests_seen, misses, agent.translated_writes);
  atc_counters(0);
endtask

// ATS_RANDOM
// Rings with ATS on or off per VF, faults, late and missing answers,
// invalidates, held readers and register traffic
int restarts;

task automatic read_loop(int f, int min_len, int max_len, int max_gap);
  cm_req r;
  while (traffic_on) begin
    guest[f].window_read($urandom_range(max_len, min_len), r);
    repeat ($urandom_range(max_gap)) @(posedge clk);
  end
endtask

// A ring shut down by translation faults is enabled again once its status
// write-back has arrived
task automatic ring_keeper(int f, int k, longint stop);
  fork
    ring[f].run(stop);
  join_none
  while (vif.cycle < stop) begin
    @(posedge clk);
    if (!host.ring[f].status_wb_seen) continue;
    ring[f].running = 0;
    repeat (host.grace + ring[f].gap_max) @(posedge clk);
    ring[f].disable_ring();
    repeat (200) @(posedge clk);
    ring[f].setup(k, 8);
    ring[f].enable();
    restarts++;
    fork
      ring[f].run(stop);
    join_none
  end
endtask

int ring_sizes[CM_NFUNC];
longint random_stop;

task automatic random_event(int f);
  int roll = $urandom_range(99);
  if (roll < 30) begin
    vif.ats_en[f] = !vif.ats_en[f];
    if (!vif.ats_en[f] && $urandom_range(1))
      agent.remap_silent(f, agent.ring_page(f, host.ring[f].entries));
    $display("ats_random: VF %0d ATS %s at cycle %0d", f, vif.ats_en[f] ? "on" : "off", vif.cycle);
    repeat (agent.grace + 100) @(posedge clk);
  end else if (roll < 45) begin
    agent.send_bogus(f);
  end else if (roll < 72 && roll >= 60) begin
    $display("ats_random: VF %0d FLR at cycle %0d", f, vif.cycle);
    ring[f].running = 0;
    flr(f);
    repeat (ring[f].gap_max + 100) @(posedge clk);
    ring[f].program_msix();
    ring[f].setup(ring_sizes[f], 8);
    ring[f].enable();
    fork
      ring[f].run(random_stop);
    join_none
  end else if (roll < 60) begin
    vif.bus_master_en[f] = 1'b0;
    $display("ats_random: VF %0d bus mastering off at cycle %0d", f, vif.cycle);
    repeat ($urandom_range(4000, 500)) @(posedge clk);
    vif.bus_master_en[f] = 1'b1;
  end else begin
    void'(agent.invalidate(
        f,
        agent.ring_page(
            f, host.ring[f].entries + $urandom_range(64)
        ),
        $urandom_range(
            5
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            1)
    ));
  end
endtask

task automatic test_ats_random();
  longint run_cycles = 150000;
  longint stop;
  void'($value$plusargs("RUN_CYCLES=%d", run_cycles));
  ring_credits();
  boot($urandom());
  ctrl.err_ready_pct = $urandom_range(100, 50);
  agent.latency_min = 20;
  agent.latency_max = $urandom_range(3000, 300);
  agent.answer_pct = '{
      90,
      $urandom_range(3),
      $urandom_range(3),
      $urandom_range(3),
      $urandom_range(2),
      $urandom_range(2)
  };
  agent.s_pct = 25;
  agent.u_pct = 2;
  agent.pass_pct = 50;
  wait_healthy(30000);
  set_timeout(4096);
  $display("ats_random: latency up to %0d, answers %p", agent.latency_max, agent.answer_pct);

  // Readers on the lowest weight, so that the rings cross pages
  for (int f = 9; f <= 10; f++)
    write_reg(0, CM_POOL_CFG + 16'(4 * f), (32'(CM_CAP_DEF) << CM_POOL_CFG_CAP_LO) | 32'd1);

  traffic_on = 1;
  stop = vif.cycle + run_cycles;
  random_stop = stop;
  for (int f = 1; f <= 6; f++) begin
    ring_sizes[f] = $urandom_range(10, 7);
    ring[f].high = $urandom_range(1);
    ring[f].gap_min = $urandom_range(200, 10);
    ring[f].gap_max = ring[f].gap_min + $urandom_range(1500);
    vif.msix_en[f] = 1'b1;
    ring[f].program_msix();
    ring[f].setup(ring_sizes[f], $urandom_range(8, 1));
    vif.ats_en[f] = $urandom_range(3) != 0;
    ring[f].enable();
    $display("ats_random: VF %0d ring 2^%0d, ATS %s", f, ring_sizes[f],
             vif.ats_en[f] ? "on" : "off");
  end
  for (int f = 1; f <= 6; f++) begin
    automatic int g = f;
    fork
      ring_keeper(g, ring_sizes[g], stop);
    join_none
    if ($urandom_range(5) == 0) begin
      fork
        read_loop(g, 2, 16, 800);
      join_none
    end
    if ($urandom_range(2) == 0) begin
      fork
        register_loop(g, 500);
      join_none
    end
  end
  for (int f = 9; f <= 10; f++) begin
    automatic int g = f;
    fork
      read_loop(g, 1, 16, 600);
    join_none
  end
  agent.inval_gap = $urandom_range(6000, 1500);

  while (vif.cycle < stop - 20000) begin
    repeat ($urandom_range(12000, 4000)) @(posedge clk);
    random_event($urandom_range(6, 1));
  end
  while (vif.cycle < stop) @(posedge clk);
  agent.inval_gap = 0;
  for (int f = 1; f <= 6; f++) vif.bus_master_en[f] = 1'b1;
  repeat (8000) @(posedge clk);
  quiesce(40000);
  wait_invals(-1, 20000, "ats_random");
  $display("ats_random: %0d ring restarts after translation faults", restarts);
  check(agent.translated_writes > 0, "ats_random: no translated write");
  check(agent.crossings > 0, "ats_random: no ring crossed a page");
  atc_counters(-1);
endtask

// WITHDRAWN WRITES AND MESSAGES
// Posted credits are held until the posted port of the TX arbiter is full.
// That port holds at most 9 beats, so once a function's ring writes or
// messages may no longer go, only those of its TLPs that arrive within the
// first 9 beats of posted TLPs after the event were taken before it. The
// ports inside the block are only looked at to time the event.
localparam int POSTED_PORT_BEATS = 9;

function automatic int log_beats(cm_host_write w);
  return 1 + (w.payload.size() + 3) / 4;
endfunction

function automatic bit dma_offers(int f);
  return u_cm_top.dma_txa_valid && !u_cm_top.txa_dma_ready && u_cm_top.dma_txa_sop &&
      u_cm_top.dma_txa_data[CM_PD_FUNC_LO+:6] == f &&
      u_cm_top.dma_txa_data[CM_PD_AT_LO+:2] == CM_AT_TRANSLATED;
endfunction

// The VF whose message waits on the MSI-X port, or -1
function automatic int msix_offer_func();
  if (!(u_cm_top.msix_txa_valid && !u_cm_top.txa_msix_ready && u_cm_top.msix_txa_sop)) return -1;
  if (u_cm_top.msix_txa_data[CM_PD_FUNC_LO+:6] == 0) return -1;
  return int'(u_cm_top.msix_txa_data[CM_PD_FUNC_LO+:6]);
endfunction

// Posted TLPs of function f logged from index mark on must each start within
// the posted port's beats. Returns how many there were.
function automatic int late_tlps(int f, int mark, bit translated_only, string what);
  int beats = 0;
  int count = 0;
  for (int i = mark; i < host.log.size(); i++) begin
    cm_host_write w = host.log[i];
    if (w.func == f && (!translated_only || w.at == CM_AT_TRANSLATED)) begin
      count++;
      check(beats + 1 <= POSTED_PORT_BEATS, $sformatf(
            "%s: %s TLP of VF %0d to %h after %0d beats of later posted TLPs",
            what,
            w.at == CM_AT_TRANSLATED ? "translated" : "untranslated",
            f,
            w.addr,
            beats
            ));
    end
    beats += log_beats(w);
  end
  return count;
endfunction

typedef enum int {
  OFFER_TRANSLATED,
  OFFER_MESSAGE
} offer_e;

// The function whose wanted TLP waits on its port: a translated write of f,
// or a message of any VF
function automatic int offer_func(int f, offer_e kind);
  if (kind == OFFER_MESSAGE) return msix_offer_func();
  return dma_offers(f) ? f : -1;
endfunction

// Holds posted credits at a random point of the traffic and waits until the
// wanted producer offers a first beat that the full posted port does not
// take. Returns the function of that TLP, or -1.
task automatic hold_until(int f, offer_e kind, string what, output int found);
  longint start;
  int steady = 0;
  int last = -1;
  repeat ($urandom_range(900, 20)) @(posedge clk);
  posted_held = 1;
  wait_posted_blocked(what);
  start = vif.cycle;
  while (steady < 16 && vif.cycle < start + 8000) begin
    int now;
    @(posedge clk);
    now = offer_func(f, kind);
    steady = (now >= 0 && now == last) ? steady + 1 : 0;
    last = now;
  end
  found = steady >= 16 ? last : -1;
endtask

// ATS_WITHDRAW
// ATS enable of a VF falls while its translated ring write waits on the ring
// engine's port behind held posted credits. The write is dropped, so no
// translated write of the VF may follow the ones already taken. A few falls
// come with no such write offered.
//
// A ring has at most one TLP on the TX arbiter that has not started, so the
// posted port is filled by the invalidate completions of another VF, which
// has ATS on and no ring. The credits are held just after an entry of the
// ring arrives, and the flood of completions fills the port before the next
// entry is staged.
task automatic flood_until_offered(int f, int g, string what, output int found);
  longint start = vif.cycle;
  longint entries = host.ring[f].entries;
  int steady = 0;
  while (host.ring[f].entries == entries && vif.cycle < start + 20000) @(posedge clk);
  repeat (20) @(posedge clk);
  posted_held = 1;
  for (int n = 0; n < 14; n++) void'(agent.invalidate(g, xlat_page_t'(64'h7_0000 + n), 0, 0, 0));
  wait_posted_blocked(what);
  start = vif.cycle;
  while (steady < 16 && vif.cycle < start + 8000) begin
    @(posedge clk);
    steady = dma_offers(f) ? steady + 1 : 0;
  end
  found = steady >= 16 ? f : -1;
endtask

task automatic test_ats_withdraw();
  int f = 3;
  int g = 5;
  int attempts = 0;
  int trials = 0;
  int offered = 0;
  int late = 0;
  bit [31:0] value;
  ring_credits();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 256;
  boot(16'h0500);
  agent.latency_min = 20;
  agent.latency_max = 200;
  fork
    hold_posted_loop();
  join_none
  wait_healthy(20000);
  ats_ring(f, 8, 1);
  vif.ats_en[g] = 1'b1;
  fork
    ring[f].run(vif.cycle + 10000000);
  join_none
  wait_entries(f, 16, 60000, "ats_withdraw start");

  while (attempts < 60 && offered < 6) begin
    string what;
    int mark;
    int found;
    bit hit;
    attempts++;
    if (attempts % 4 == 1) hold_until(f, OFFER_TRANSLATED, "ats_withdraw", found);
    else flood_until_offered(f, g, "ats_withdraw", found);
    hit = found == f;
    if (!hit && trials - offered >= 2) begin
      release_posted();
      wait_invals(g, 20000, "ats_withdraw");
      continue;
    end
    trials++;
    if (hit) offered++;
    what = $sformatf("ats_withdraw fall %0d (%s)", trials, hit ? "write offered" : "none offered");

    mark = host.log.size();
    vif.ats_en[f] = 1'b0;
    repeat (50) @(posedge clk);
    release_posted();
    wait_invals(g, 20000, what);
    wait_entries(f, host.ring[f].entries + 4, 60000, what);
    late += late_tlps(f, mark, 1, what);

    // The ring restarts with ATS on once nothing of it is in flight
    ring[f].disable_ring();
    repeat (agent.grace + ring[f].gap_max) @(posedge clk);
    vif.ats_en[f] = 1'b1;
    ring[f].setup(8, 1);
    ring[f].enable();
    fork
      ring[f].run(vif.cycle + 10000000);
    join_none
    // Translations of the first pages are in place before the next hold, so
    // that no write-back taken before a fall reports a translation wait
    wait_entries(f, 24, 60000, $sformatf("%s, after the restart", what));
  end
  $display("ats_withdraw: %0d falls, %0d with a write offered, %0d translated writes after them",
           trials, offered, late);
  check(offered >= 6, $sformatf(
        "ats_withdraw: a translated write was offered at only %0d of %0d holds", offered, attempts
        ));
  quiesce(30000);
  read_reg(f, CM_RING_DISCARDS, value);
  $display("ats_withdraw: RING_DISCARDS %0d", value);
  atc_counters(0);
endtask

// ATS_MASTER_OFF
// Bus mastering of a VF goes off while its MSI-X message waits on the MSI-X
// port behind held posted credits. The message is withdrawn, keeps its
// pending bit and is sent once bus mastering returns. The vector is masked
// while the posted port fills and unmasked once the ring engine waits on it,
// so that the message is built when the port cannot take it.
function automatic bit dma_blocked();
  return u_cm_top.dma_txa_valid && !u_cm_top.txa_dma_ready;
endfunction

task automatic test_ats_master_off();
  int f = 4;
  int attempts = 0;
  int offered = 0;
  bit [31:0] value;
  ring_credits();
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 256;
  boot(16'h0600);
  agent.latency_min = 20;
  agent.latency_max = 200;
  fork
    hold_posted_loop();
  join_none
  wait_healthy(20000);
  ats_ring(f, 8, 1);
  ring[2].program_msix();
  ring[2].setup(8, 2);
  vif.msix_en[2] = 1'b1;
  ring[2].enable();
  fork
    ring[f].run(vif.cycle + 10000000);
    ring[2].run(vif.cycle + 10000000);
  join_none
  wait_entries(f, 16, 60000, "ats_master_off start");

  while (attempts < 20 && offered < 6) begin
    string what;
    int mark;
    int steady = 0;
    longint start;
    longint sent_before;
    attempts++;
    what = $sformatf("ats_master_off hold %0d", attempts);
    ring[f].set_mask(0, 1);
    wait_entries(f, host.ring[f].entries + 2, 60000, what);
    posted_held = 1;
    wait_posted_blocked(what);
    start = vif.cycle;
    while (steady < 16 && vif.cycle < start + 8000) begin
      @(posedge clk);
      steady = dma_blocked() ? steady + 1 : 0;
    end
    ring[f].set_mask(0, 0);
    steady = 0;
    start  = vif.cycle;
    while (steady < 16 && vif.cycle < start + 2000) begin
      @(posedge clk);
      steady = msix_offer_func() == f ? steady + 1 : 0;
    end
    if (steady < 16) begin
      release_posted();
      continue;
    end
    offered++;

    mark = host.log.size();
    vif.bus_master_en[f] = 1'b0;
    repeat (50) @(posedge clk);
    release_posted();
    repeat (2000) @(posedge clk);
    void'(late_tlps(f, mark, 0, what));
    read_reg(f, CM_PBA_LO, value);
    check(value[0], $sformatf(
          "%s: vector 0 not pending after its message was withdrawn (PBA %h)", what, value));
    sent_before = host.msix[f].messages[0];
    vif.bus_master_en[f] = 1'b1;
    wait_messages(f, 0, sent_before + 1, 2000, what);
    wait_entries(f, host.ring[f].entries + 4, 60000, what);
  end
  $display("ats_master_off: a message offered at %0d of %0d holds", offered, attempts);
  check(offered >= 6, $sformatf(
        "ats_master_off: a message was offered at only %0d of %0d holds", offered, attempts));
  quiesce(30000);
  atc_counters(0);
endtask

// ATS_CREDITS_ZERO
// Non-posted header and posted data credits start at zero, so the first
// translation requests and ring writes wait until the limits move. The
// non-posted data limit stays at zero, because a translation request carries
// no data and must not wait for it.
task automatic test_ats_credits_zero();
  int f = 3;
  longint start;
  ring_credits();
  ctrl.credit_inf[CRED_PD]   = 0;
  ctrl.credit_init[CRED_PD]  = 0;
  ctrl.credit_inf[CRED_NPH]  = 0;
  ctrl.credit_init[CRED_NPH] = 0;
  ctrl.credit_inf[CRED_NPD]  = 0;
  ctrl.credit_init[CRED_NPD] = 0;
  boot(16'h0100);
  agent.latency_min = 20;
  agent.latency_max = 200;
  wait_healthy(20000);
  ats_ring(f, 9, 16);
  traffic_on = 1;
  fork
    ring[f].run(vif.cycle + 10000000);
  join_none

  // Nothing leaves while both limits stay at zero
  repeat (3000) @(posedge clk);
  check(agent.requests_seen == 0, $sformatf(
        "ats_credits_zero: %0d translation requests with no header credit", agent.requests_seen));
  check(host.ring[f].entries == 0, $sformatf(
        "ats_credits_zero: %0d ring entries with no posted data credit", host.ring[f].entries));

  // Header credits only: requests leave, ring writes still wait
  ctrl.limit[CRED_NPH] = 2;
  start = vif.cycle;
  while (agent.requests_seen == 0 && vif.cycle < start + 2000) @(posedge clk);
  check(agent.requests_seen > 0,
        "ats_credits_zero: no translation request after NPH credits returned");
  repeat (2000) @(posedge clk);
  check(host.ring[f].entries == 0, $sformatf(
        "ats_credits_zero: %0d ring entries with no posted data credit", host.ring[f].entries));

  // Data credits return, and the ring goes on
  ctrl.limit[CRED_PD] = 64;
  wait_entries(f, 200, 100000, "ats_credits_zero after the data credits returned");
  quiesce(30000);
  ring_counters(f);
  atc_counters(0);
endtask

// ATS_SWEEP_FAULT
// A fault answer meets a sweep's clear in the cache while its function has
// one fault counted. Each round releases the answer a set time after the
// posted credits that hold the sweep back, and moves that time by the
// distance it measured between the handover and the clear, so that the
// answer comes to meet the clear. An answer handed over before the clear is a
// second fault and must shut the ring down. One handed over in the clear's
// cycle or later must not, because its request is stale.
localparam int SWEEP_K = 8;

longint sweep_clear_at[CM_NFUNC];
longint followed_at;
int followed_func = -1;
bit [7:0] followed_tag;

always @(posedge clk) begin
  if (vif.rst_n === 1'b1) begin
    if (u_cm_top.u_atc.u_inval.state_q == 3'd1 && !u_cm_top.u_atc.u_inval.inv_valid)
      sweep_clear_at[u_cm_top.u_atc.u_inval.sweep_func_q] = vif.cycle;
    if (u_cm_top.u_atc.u_slots.cpl_valid && u_cm_top.u_atc.u_slots.cpl_func == 6'(followed_func) &&
        u_cm_top.u_atc.u_slots.cpl_tag == {2'b00, followed_tag})
      followed_at = vif.cycle;
  end
end

// Posted credits back after a fixed delay, so the sweep starts at the same
// distance from the release in every round
function automatic void release_posted_now();
  posted_held = 0;
  foreach (ctrl.returns[i]) if (ctrl.returns[i].kind <= CRED_PD) ctrl.returns[i].due = vif.cycle + 4;
endfunction

task automatic sweep_fault_round(int f, xlat_answer_e kind, int delay, string what,
                                 output longint offset, output bit shut);
  xlat_page_t page = agent.ring_page(f, host.ring[f].entries);
  cm_xlat_req first = null;
  cm_xlat_req retry = null;
  bit [31:0] status;
  longint start = vif.cycle;
  longint released;

  // FIRST FAULT, AND THE RETRY'S ANSWER HELD
  // Every other answer is held with it, so no success clears the count.
  agent.force_answer(f, XLAT_UR, 30, 0, page);
  agent.force_answer(f, kind, 60, 0, page);
  void'(agent.invalidate(f, page, 0, 0, 0));
  while (retry == null && vif.cycle < start + 20000) begin
    @(posedge clk);
    foreach (agent.history[i]) begin
      cm_xlat_req r = agent.history[i];
      if (r.func != f || r.page != page || r.sent <= start) continue;
      if (first == null) first = r;
      else if (r != first) retry = r;
    end
    if (first != null && first.delivered) agent.hold_answers = 1;
  end
  check(retry != null, $sformatf("%s: no retry after the first fault", what));
  if (retry == null) return;
  while (!retry.delivered && vif.cycle < start + 20000) @(posedge clk);
  followed_func = f;
  followed_tag  = retry.tag;
  followed_at   = 0;

  // SWEEP
  // Completions of the invalidates wait for posted credits, in the TX
  // arbiter's posted buffer of 9 beats and then in the cache, so the queue of
  // 4 fills and the rest turn into pending bits
  posted_held   = 1;
  wait_posted_blocked(what);
  repeat (500) @(posedge clk);
  for (int n = 0; n < 16; n++)
    void'(agent.invalidate(f, agent.ring_page(f, host.ring[f].entries + CM_PAGE_ENTRIES * (1 + n % 3)),
                           0, 0, 0));
  while (agent.rx_queue.size() > 0) @(posedge clk);
  repeat (300) @(posedge clk);
  check(u_cm_top.u_atc.u_slots.fault_q[f] === 1'b1, $sformatf(
        "%s: VF %0d has no fault counted before the sweep", what, f));

  released = vif.cycle;
  release_posted_now();
  repeat (delay) @(posedge clk);
  agent.release_held();
  agent.hold_answers = 0;
  wait_invals(f, 20000, what);
  repeat (2000) @(posedge clk);
  check(followed_at > released && sweep_clear_at[f] > released, $sformatf(
        "%s: answer handed over at %0d, sweep clear at %0d, credits released at %0d",
        what,
        followed_at,
        sweep_clear_at[f],
        released
        ));
  offset = followed_at - sweep_clear_at[f];
  read_reg(f, CM_RING_STATUS, status);
  shut = !status[CM_RING_ST_RUNNING];
  $display("%s: %s answer handed over %0d cycles from the sweep's clear, ring %s", what,
           kind.name(), offset, shut ? "shut down" : "running");
  if (offset < 0)
    check(shut && status[CM_RING_ST_CAUSE_LO+:3] == (kind == XLAT_UR ? CM_CAUSE_XLAT_UR :
                                                         CM_CAUSE_XLAT_TIMEOUT), $sformatf(
          "%s: second fault before the clear, RING_STATUS %h", what, status));
  else
    check(!shut, $sformatf(
          "%s: answer %0d cycles after the clear shut the ring down, RING_STATUS %h",
          what,
          offset,
          status
          ));
  followed_func = -1;
endtask

task automatic test_ats_sweep_fault();
  int f = 5;
  int g = 6;
  xlat_answer_e kinds[3] = '{XLAT_WCLEAR, XLAT_UR, XLAT_CA};
  int delay = 400;
  int landed = 0;
  int faults = 0;
  ctrl.credit_inf[CRED_PH]  = 0;
  ctrl.credit_inf[CRED_PD]  = 0;
  ctrl.credit_init[CRED_PH] = 4;
  ctrl.credit_init[CRED_PD] = 256;
  ctrl.return_min = 4;
  ctrl.return_max = 4;
  boot(16'h0B00);
  agent.latency_min = 20;
  agent.latency_max = 100;
  fork
    hold_posted_loop();
  join_none
  wait_healthy(20000);
  ats_ring(f, SWEEP_K, 1000);

  // A ring without translation spends the posted credits once they are held
  vif.msix_en[g] = 1'b1;
  ring[g].program_msix();
  ring[g].setup(SWEEP_K, 1000);
  ring[g].enable();
  fork
    ring[f].run(vif.cycle + 10000000);
    ring[g].run(vif.cycle + 10000000);
  join_none
  traffic_on = 1;

  for (int round = 0; round < 12 && landed < 3; round++) begin
    string what = $sformatf("ats_sweep_fault round %0d", round);
    longint offset;
    bit shut;
    wait_entries(f, host.ring[f].entries + 8, 80000, what);
    sweep_fault_round(f, kinds[round%3], delay, what, offset, shut);
    faults += shut ? 2 : 1;
    if (offset == 0) landed++;
    if (offset - delay > 0) delay = 0;
    else delay = delay - int'(offset);
    if (shut) begin
      ring[f].running = 0;
      ring[f].disable_ring();
      repeat (200) @(posedge clk);
      ring[f].setup(SWEEP_K, 1000);
      ring[f].enable();
      fork
        ring[f].run(vif.cycle + 10000000);
      join_none
    end
  end
  check(landed > 0, "ats_sweep_fault: no answer was handed over in the cycle of a sweep's clear");
  $display("ats_sweep_fault: %0d answers met the clear", landed);
  quiesce(30000);
  ring_counters(f);
  ring_counters(g);
  atc_counters(faults);
endtask

// ATS_UNEXP_FUNC
// Translation completions whose tag matches no request, sent with an rx_func
// of 33 to 63, a function that does not exist, and for VF 2 beside them. Each
// gives one unexpected-completion record of its own rx_func with its header.
task automatic test_ats_unexp_func();
  int funcs[] = '{33, 2, 45, 34, 63, 2, 62};
  bit [31:0] value;
  longint start;
  boot(16'h0A00);
  wait_healthy(20000);
  foreach (funcs[i]) begin
    agent.send_bogus(funcs[i]);
    repeat ($urandom_range(40, 2)) @(posedge clk);
  end
  start = vif.cycle;
  while (agent.errors_taken < funcs.size() && vif.cycle < start + 2000) @(posedge clk);
  check(agent.errors_taken == funcs.size(), $sformatf(
        "ats_unexp_func: %0d unexpected-completion records for %0d completions",
        agent.errors_taken, funcs.size()));
  read_reg(0, CM_ATC_UNEXP, value);
  check(value == funcs.size(), $sformatf("ats_unexp_func: ATC_UNEXP %0d after %0d completions",
                                         value, funcs.size()));
  quiesce(30000);
  atc_counters(0);
  $display("ats_unexp_func: %0d records, each of its completion's function", agent.errors_taken);
endtask

// RING_DISABLE_RACE
// A 2-DW write of RING_SIZE and RING_CTRL that enables a ring, and a 1-DW
// write of RING_CTRL that disables it, on RX back to back for one VF and
// three idle cycles apart for another. Each ring is then enabled again with
// ATS on and a base that is not aligned.
function automatic cm_req race_write(int f, bit [15:0] off, bit [31:0] data[$]);
  cm_req r = guest[f].make(REQ_MWR, off, data.size(), "register write");
  r.four_dw = 1;
  r.addr = guest[f].address(off, 1);
  r.tc = 0;
  r.attr = 0;
  r.tag = 0;
  r.data = data;
  return r;
endfunction

task automatic race_counters(int f, output bit [31:0] entries, output bit [31:0] discards,
                             output bit [31:0] shutdowns);
  read_reg(f, CM_RING_ENTRIES, entries);
  read_reg(f, CM_RING_DISCARDS, discards);
  read_reg(f, CM_RING_SHUTDOWNS, shutdowns);
endtask

task automatic disable_race(int f, int gap);
  cm_req enable;
  cm_req stop;
  bit [31:0] value;
  bit [31:0] entries;
  bit [31:0] discards;
  bit [31:0] shutdowns;
  bit [31:0] after[3];
  longint requests;
  string what = $sformatf("ring_disable_race VF %0d, %0d idle cycles", f, gap);

  // Ring registers with 1-DW writes, the base aligned to 2^6 entries
  ring[f].k = 6;
  ring[f].base = ring[f].ring_base();
  ring[f].wb = ring[f].wb_address(0);
  write_reg(f, CM_RING_BASE_LO, ring[f].base[31:0]);
  write_reg(f, CM_RING_BASE_HI, ring[f].base[63:32]);
  write_reg(f, CM_RING_WB_LO, ring[f].wb[31:0]);
  write_reg(f, CM_RING_WB_HI, ring[f].wb[63:32]);
  write_reg(f, CM_RING_THRESH, 32'd4);
  wait_idle(8000);

  // Enable and disable
  enable = race_write(f, CM_RING_SIZE, '{32'd6, 32'd1});
  stop = race_write(f, CM_RING_CTRL, '{32'd0});
  ctrl.enqueue_burst('{enable, stop}, gap);
  while (stop.arrival == 0) @(posedge clk);
  check(stop.arrival - enable.arrival == 2 + gap, $sformatf(
        "%s: header beats taken %0d cycles apart, expected %0d",
        what,
        stop.arrival - enable.arrival,
        2 + gap
        ));
  repeat (400) @(posedge clk);
  read_reg(f, CM_RING_CTRL, value);
  check(value == 0, $sformatf("%s: RING_CTRL %h after the disable, expected 0", what, value));
  read_reg(f, CM_RING_SIZE, value);
  check(value == 6, $sformatf("%s: RING_SIZE %h after the disable, expected 6", what, value));
  read_reg(f, CM_RING_STATUS, value);
  check(value == 0, $sformatf("%s: RING_STATUS %h after the disable, expected 0", what, value));
  race_counters(f, entries, discards, shutdowns);
  check(shutdowns == 0, $sformatf("%s: RING_SHUTDOWNS %0d after the disable", what, shutdowns));

  // A base that is not aligned shuts the ring down at its next enable,
  // before any translation is asked for
  requests = agent.requests_of[f];
  vif.ats_en[f] = 1'b1;
  repeat (100) @(posedge clk);
  write_reg(f, CM_RING_BASE_LO, ring[f].base[31:0] + 32'h1C0);
  write_reg(f, CM_RING_CTRL, 32'h1);
  wait_messages(f, CM_VEC_RING_ERR, 1, 4000, what);
  repeat (host.grace + 20) @(posedge clk);
  read_reg(f, CM_RING_STATUS, value);
  check(value == {28'd0, CM_CAUSE_BASE, 1'b0}, $sformatf(
        "%s: RING_STATUS %h after an enable with the base not aligned, expected %h",
        what,
        value,
        {28'd0, CM_CAUSE_BASE, 1'b0}
        ));
  repeat (2000) @(posedge clk);
  race_counters(f, after[0], after[1], after[2]);
  check(after[0] == entries, $sformatf(
        "%s: RING_ENTRIES %0d after the base shutdown, %0d before", what, after[0], entries));
  check(after[1] == discards, $sformatf(
        "%s: RING_DISCARDS %0d after the base shutdown, %0d before", what, after[1], discards));
  check(after[2] == shutdowns + 1, $sformatf(
        "%s: RING_SHUTDOWNS %0d after the base shutdown, %0d before", what, after[2], shutdowns));
  check(agent.requests_of[f] == requests, $sformatf(
        "%s: %0d translation requests after the base shutdown",
        what,
        agent.requests_of[f] - requests
        ));
  check(host.ring[f].stat_entries == 0, $sformatf(
        "%s: %0d ring entries received", what, host.ring[f].stat_entries));
  $display("%s: enable at cycle %0d, disable at %0d", what, enable.arrival, stop.arrival);
endtask

task automatic test_ring_disable_race();
  int vfs[2] = '{18, 17};
  int gaps[2] = '{3, 0};
  ring_credits();
  boot(16'h0B00);
  wait_healthy(20000);
  foreach (vfs[i]) begin
    vif.msix_en[vfs[i]] = 1'b1;
    ring[vfs[i]].program_msix();
  end
  settle_writes();
  foreach (vfs[i]) disable_race(vfs[i], gaps[i]);
  quiesce(20000);
  foreach (vfs[i]) ring_counters(vfs[i]);
  atc_counters(0);
endtask
