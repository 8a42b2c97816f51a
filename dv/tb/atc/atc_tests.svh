// REGISTER ACCESS
task automatic rb_access(input bit write, input int func, input bit [15:0] addr,
                         input bit [31:0] wdata, input bit [3:0] be, output bit hit,
                         output bit [31:0] rdata);
  rb_op_t op;
  longint id = rb_serial++;
  op.write = write;
  op.func = func;
  op.addr = addr;
  op.wdata = wdata;
  op.be = be;
  op.active = 1;
  rb_queue.push_back(op);
  rb_serial_q.push_back(id);
  while (!rb_hit_result.exists(id)) @(negedge clk);
  hit   = rb_hit_result[id];
  rdata = rb_result[id];
  rb_hit_result.delete(id);
  rb_result.delete(id);
endtask

task automatic reg_write(input bit [15:0] addr, input bit [31:0] wdata, input bit [3:0] be = 4'hF);
  bit hit;
  bit [31:0] rdata;
  rb_access(1, 0, addr, wdata, be, hit, rdata);
endtask

task automatic reg_read(input bit [15:0] addr, output bit [31:0] rdata);
  bit hit;
  rb_access(0, 0, addr, 0, 4'hF, hit, rdata);
endtask

task automatic reg_expect(input bit [15:0] addr, input bit [31:0] want);
  bit [31:0] rdata;
  reg_read(addr, rdata);
  if (rdata !== want) fail($sformatf("register %h reads %h, expected %h", addr, rdata, want));
endtask

task automatic reg_range(input bit [15:0] addr, input string name, input longint low,
                         input longint high);
  bit [31:0] rdata;
  reg_read(addr, rdata);
  if (longint'(rdata) < low || longint'(rdata) > high) begin
    fail($sformatf("%s reads %0d, expected %0d to %0d", name, rdata, low, high));
  end
endtask

task automatic check_counters();
  reg_range(CM_ATC_REQS, "ATC_REQS", c_reqs, c_reqs);
  reg_range(CM_ATC_MISSES, "ATC_MISSES", c_misses, c_misses);
  reg_range(CM_ATC_FAULTS, "ATC_FAULTS", c_faults_min, c_faults_max);
  reg_range(CM_ATC_INVALS, "ATC_INVALS", c_invals, c_invals);
  reg_range(CM_ATC_UNEXP, "ATC_UNEXP", c_unexp_min, c_unexp_max);
  reg_range(CM_ATC_SWEEPS, "ATC_SWEEPS", (invals_open_max > CM_INVQ_DEPTH + 1) ? 1 : 0,
            inval_total);
  reg_expect(CM_ATC_TIMEOUT, 32'(timeout_cycles));
endtask

task automatic set_timeout(input int cycles);
  reg_write(CM_ATC_TIMEOUT, 32'(cycles));
  repeat (2) @(negedge clk);
endtask

// RESET
task automatic do_reset(input bit access_first);
  lookup_t op;
  @(negedge clk);
  rst_n = 1'b0;
  n_resets++;
  clear_models();
  rb_queue.delete();
  rb_serial_q.delete();
  timeout_cycles = CM_ATC_TIMEOUT_DEF;
  invals_open_max = 0;
  inval_total = 0;
  flr_want = '0;
  repeat (pick(2, 5)) @(negedge clk);

  // a register read and a probe in the first cycle after the release
  if (access_first) begin
    rb_op_t rb;
    int f = random_ring_func();
    rb.write = 0;
    rb.func = 0;
    rb.addr = CM_ATC_TIMEOUT;
    rb.be = 4'hF;
    rb.wdata = 0;
    rb.active = 1;
    rb_queue.push_back(rb);
    rb_serial_q.push_back(rb_serial++);
    if (f > 0 && ats_want[f]) begin
      op.kind = LOOKUP_KIND_PROBE;
      op.func = f;
      op.page = ring_base[f];
      op.from_ring = 0;
      lk_raw.push_back(op);
    end
    release_pending = 1;
    @(negedge clk);
    release_pending = 0;
  end
  rst_n = 1'b1;
endtask

// RINGS
function automatic void start_ring(int f, int k);
  ring_pages[f] = 1 << (k - 6);
  ring_base[f] = {$urandom, $urandom} & ~page_t'(ring_pages[f] - 1);
  ring_enabled[f] = 1;
  ring_auto[f] = 1;
  ring_prod[f] = 0;
  ring_need_probe[f] = 1;
  ring_ok[f] = 0;
  ring_wait_pulse[f] = 0;
  ring_prefetch[f] = 0;
  ring_restart_at[f] = 0;
  ats_want[f] = 1;
  bm_want[f] = 1;
endfunction

task automatic wait_ring(input int f, input int limit);
  int n = 0;
  while (!(ring_ok[f] && ring_enabled[f]) && n < limit) begin
    @(negedge clk);
    n++;
  end
  if (n == limit) fail($sformatf("ring of function %0d did not get its page translated", f));
endtask

task automatic wait_inval(input atc_inval inv, input int limit);
  int n = 0;
  if (inv == null) return;
  while (!inv.done && n < limit) begin
    @(negedge clk);
    n++;
  end
  if (!inv.done)
    fail($sformatf("no invalidate completion for function %0d ITag %0d", inv.func, inv.itag));
endtask

function automatic void force_answer(int f, page_t page, int answer, int latency);
  key_t k = make_key(f, page);
  forced_answer[k].push_back(answer);
  forced_latency[k].push_back(latency);
endfunction

function automatic bit settled();
  if (rx_queue.size() != 0 || rx_cur != null || answers.size() != 0 || held.size() != 0) return 0;
  if (on_txa.size() != 0) return 0;
  if (invals_open != 0 || writes.size() != 0 || lk_flight.size() != 0 || lk_busy) return 0;
  if (lk_raw.size() != 0 || rb_queue.size() != 0) return 0;
  if (exp_retry.size() != 0 || exp_miss.size() != 0 || exp_err.size() != 0) return 0;
  if (exp_stop.size() != 0) return 0;
  foreach (reqs[i]) if (reqs[i].state <= REQ_STALE) return 0;
  foreach (invals[i]) if (!invals[i].done) return 0;
  for (int f = 0; f < CM_NFUNC; f++) if (exp_fill[f].size() != 0) return 0;
  return 1;
endfunction

// Stops new traffic, lets everything outstanding finish and checks the
// statistics once nothing moves.
task automatic settle();
  int n = 0;
  int limit = 3 * timeout_cycles + 20000;
  generating = 0;
  hold_inv_ready = 0;
  hold_req_ready = 0;
  answer_hold = 0;
  while (held.size() > 0) rx_queue.push_back(held.pop_front());
  flr_want = '0;
  bm_want  = '1;
  while (!settled() && n < limit) begin
    @(negedge clk);
    n++;
  end
  if (!settled()) begin
    fail($sformatf(
         {
           "not settled after %0d cycles: rx %0d answers %0d invalidates open %0d ",
           "writes %0d retries %0d misses %0d reports %0d stops %0d"
         },
         limit,
         rx_queue.size(),
         answers.size(),
         invals_open,
         writes.size(),
         exp_retry.size(),
         exp_miss.size(),
         exp_err.size(),
         exp_stop.size()
         ));
  end
  repeat (16) @(negedge clk);
  check_counters();
endtask

task automatic run_for(input int cycles);
  longint stop_at = cycle + cycles;
  while (cycle < stop_at) @(negedge clk);
endtask

// TESTS
task automatic test_regs();
  bit hit;
  bit [31:0] rdata;
  bit [15:0] unmapped[5] = '{16'h4A1C, 16'h4A20, 16'h49F8, 16'h4000, 16'h0000};
  reg_expect(CM_ATC_TIMEOUT, 32'h8000);
  for (bit [15:0] a = CM_ATC_REQS; a <= CM_ATC_SWEEPS; a += 4) reg_expect(a, 0);
  foreach (unmapped[i]) rb_access(0, 0, unmapped[i], 0, 4'hF, hit, rdata);

  // clamps and byte enables
  reg_write(CM_ATC_TIMEOUT, 0);
  reg_expect(CM_ATC_TIMEOUT, CM_ATC_TIMEOUT_MIN);
  reg_write(CM_ATC_TIMEOUT, 32'hFFFF_FFFF);
  reg_expect(CM_ATC_TIMEOUT, 32'h000F_FFFF);
  reg_write(CM_ATC_TIMEOUT, 32'h0000_8000);
  reg_write(CM_ATC_TIMEOUT, 32'h0000_0012, 4'b0001);
  reg_expect(CM_ATC_TIMEOUT, 32'h0000_8012);
  reg_write(CM_ATC_TIMEOUT, 32'h00AB_0000, 4'b0100);
  reg_expect(CM_ATC_TIMEOUT, 32'h000B_8012);
  reg_write(CM_ATC_TIMEOUT, 32'h0000_0300, 4'b0011);
  reg_expect(CM_ATC_TIMEOUT, 32'h000B_0300);
  reg_write(CM_ATC_REQS, 32'h1234_5678);
  reg_expect(CM_ATC_REQS, 0);

  // traffic, then a reset with accesses in its first cycle
  set_timeout(1500);
  start_ring(3, 8);
  start_ring(20, 7);
  generating = 1;
  run_for(6000);
  settle();
  generating = 1;
  run_for(1000);
  generating = 0;
  do_reset(1);
  repeat (4) @(negedge clk);
  run_for(40);
  check_counters();
  set_timeout(1500);
  generating = 1;
  run_for(4000);
  settle();
endtask

task automatic test_random();
  int rings = 0;
  set_timeout(pick(CM_ATC_TIMEOUT_MIN, 2500));
  while (rings < 8) begin
    int f = pick(1, CM_NVF);
    if (!ring_enabled[f]) begin
      start_ring(f, pick(7, 9));
      rings++;
    end
  end
  ats_want[0] = 1;
  bm_want[0]  = 1;
  generating  = 1;
  while (cycle < cycles_max) begin
    run_for(with_resets ? pick(2500, 6000) : cycles_max);
    if (with_resets && cycle < cycles_max) begin
      int t = timeout_cycles;
      generating = 0;
      do_reset(1);
      repeat (3) @(negedge clk);
      set_timeout(t);
      generating = 1;
    end
  end
  settle();
endtask

// Completion lands between the clear and the stale mark (P1), and the
// invalidate passes a completion already sent.
task automatic test_p1();
  int f = 5;
  int gaps[10] = '{0, 1, 2, 3, 4, 5, 6, 8, 30, 120};
  bit [31:0] unexp_now;
  bit [31:0] unexp_before = 0;
  longint unexp_min_before = 0;
  longint unexp_max_before = 0;
  set_timeout(4096);
  rx_beat_pct = 100;
  start_ring(f, 7);
  generating = 1;
  wait_ring(f, 3000);
  for (int it = 0; it < 20; it++) begin
    bit inval_first = it < 10;
    int gap = gaps[it%10];
    page_t page = ring_page(f, ring_prod[f]);
    atc_tlp c;
    atc_inval inv;
    int n = 0;

    // a plain invalidate makes the ring ask for the page again
    force_answer(f, page, ANS_OK, pick(40, 80));
    answer_hold = 1;
    wait_inval(send_inval(f, page, 0, 0, 0, 0), 2000);
    while (held.size() == 0 && n < 3000) begin
      @(negedge clk);
      n++;
    end
    if (held.size() == 0) begin
      fail("no request for the page after its invalidation");
      answer_hold = 0;
      continue;
    end

    // the host answered, then moves the page and invalidates it
    c = held.pop_front();
    answer_hold = 0;
    while (held.size() > 0) rx_queue.push_back(held.pop_front());
    host.remap(f, page);
    host.inval_busy[make_key(f, block_of(page))] = 1;
    if (inval_first) begin
      inv = send_inval(f, page, 0, 1, 0, 0);
      c.gap_before = gap;
      rx_queue.push_back(c);
    end else begin
      rx_queue.push_back(c);
      inv = send_inval(f, page, 0, 1, 0, gap);
    end
    wait_inval(inv, 4000);
    repeat (4) @(negedge clk);
    wait_ring(f, 4000);
    run_for(pick(50, 300));
    reg_read(CM_ATC_UNEXP, unexp_now);
    if (longint'(unexp_now - unexp_before) < c_unexp_min - unexp_min_before ||
          longint'(unexp_now - unexp_before) > c_unexp_max - unexp_max_before) begin
      fail($sformatf(
           "ATC_UNEXP moved by %0d at gap %0d with the %s first, expected %0d",
           unexp_now - unexp_before,
           gap,
           inval_first ? "invalidate" : "completion",
           c_unexp_min - unexp_min_before
           ));
    end
    unexp_before = unexp_now;
    unexp_min_before = c_unexp_min;
    unexp_max_before = c_unexp_max;
  end

  // the same with a fault: the retry's CA answer is passed by the
  // invalidate, so it is discarded and no stop follows
  for (int gap = 0; gap < 4; gap++) begin
    page_t page = ring_page(f, ring_prod[f]);
    atc_tlp c = null;
    atc_inval inv;
    int n = 0;
    force_answer(f, page, ANS_UR, pick(20, 40));
    force_answer(f, page, ANS_CA, pick(40, 80));
    answer_hold = 1;
    void'(send_inval(f, page, 0, 0, 0, 0));
    while (c == null && n < 4000) begin
      while (held.size() > 0) begin
        if (held[0].answer == ANS_CA) c = held.pop_front();
        else rx_queue.push_back(held.pop_front());
      end
      @(negedge clk);
      n++;
    end
    answer_hold = 0;
    if (c == null) begin
      fail("no retry after the UR answer");
      continue;
    end
    host.remap(f, page);
    host.inval_busy[make_key(f, block_of(page))] = 1;
    inv = send_inval(f, page, 0, 1, 0, 0);
    c.gap_before = gap;
    rx_queue.push_back(c);
    wait_inval(inv, 4000);
    wait_ring(f, 4000);
    run_for(pick(50, 300));
  end
  settle();
endtask

// A final lookup in the cycle of the clear (P2): the engine keeps final
// lookups back to back and retires slowly while pages are moved.
task automatic test_p2();
  int f = 7;
  set_timeout(4096);
  retire_min = 20;
  retire_max = 90;
  lookup_pct = 100;
  start_ring(f, 7);
  generating = 1;
  wait_ring(f, 3000);
  for (int it = 0; it < 32; it++) begin
    run_for(pick(30, 120) + it % 8);
    remap_block(f, ring_page(f, ring_prod[f]), 0);
    foreach (invals[i]) wait_inval(invals[i], 4000);
    wait_ring(f, 4000);
  end
  settle();
endtask

// Late completions: one after a second interval, when its slot may have
// been reused (DR2), one inside the quarantine.
task automatic test_late();
  int t = CM_ATC_TIMEOUT_MIN;
  set_timeout(t);
  start_ring(3, 7);
  start_ring(9, 7);
  start_ring(4, 9);
  ring_enabled[4] = 0;
  ring_auto[4] = 0;
  force_answer(3, ring_base[3], ANS_LATE, 2 * t + 400);
  force_answer(9, ring_base[9], ANS_LATE, t + 300);
  generating = 1;
  for (int i = 0; i < 140; i++) begin
    lookup_t op;
    op.kind = LOOKUP_KIND_PREFETCH;
    op.func = 4;
    op.page = ring_base[4] + page_t'(i);
    op.from_ring = 0;
    lk_raw.push_back(op);
    if (i % 20 == 10) send_bogus_completion();
    run_for(pick(20, 40));
  end
  settle();
  if (n_late != 2) fail($sformatf("%0d late completions seen, expected 2", n_late));
  if (n_unexp < 8) fail($sformatf("only %0d unexpected completions sent", n_unexp));
endtask

// Faults of every kind, twice in a row, and a success between two faults.
task automatic test_fault();
  int funcs [8] = '{1, 2, 3, 4, 6, 8, 10, 12};
  int first [8] = '{ANS_WCLEAR, ANS_UR, ANS_CA, ANS_NONE, ANS_WCLEAR, ANS_CA, ANS_UR, ANS_NONE};
  int second[8] = '{ANS_WCLEAR, ANS_UR, ANS_CA, ANS_NONE, ANS_UR, ANS_NONE, ANS_OK, ANS_OK};
  set_timeout(CM_ATC_TIMEOUT_MIN);
  foreach (funcs[i]) begin
    start_ring(funcs[i], 7);
    ring_auto[funcs[i]] = 0;
    force_answer(funcs[i], ring_base[funcs[i]], first[i], pick(20, 60));
    force_answer(funcs[i], ring_base[funcs[i]], second[i], pick(20, 60));
    if (i >= 6) force_answer(funcs[i], ring_base[funcs[i]] + 1, ANS_WCLEAR, pick(20, 60));
  end
  generating = 1;
  run_for(4 * CM_ATC_TIMEOUT_MIN + 3000);
  settle();
  if (n_stops != 6) fail($sformatf("%0d ring stops, expected 6", n_stops));
  if (retry_delay_max > 32)
    fail($sformatf("a retry came %0d cycles after its fault", retry_delay_max));
endtask

// More invalidates than the queue holds while TX holds the completions (R4).
task automatic test_sweep();
  atc_inval inv;
  lookup_t  op;
  set_timeout(4096);
  start_ring(9, 8);
  start_ring(12, 7);
  ats_want[0] = 1;
  bm_want[0]  = 1;
  generating  = 1;
  wait_ring(9, 3000);
  wait_ring(12, 3000);

  // an outstanding request the sweep must mark stale
  op.kind = LOOKUP_KIND_PREFETCH;
  op.func = 9;
  op.page = ring_base[9] + 40;
  op.from_ring = 0;
  force_answer(9, op.page, ANS_OK, 900);
  lk_raw.push_back(op);
  run_for(20);

  hold_inv_ready = 1;
  for (int i = 0; i < 14; i++) begin
    if (i == 9) agent_id[9] = 16'($urandom);
    void'(send_inval(9, ring_page(9, pick(0, 255)), pick(0, 2), 0, 0, 0));
  end
  remap_block(9, ring_page(9, ring_prod[9]), 0);
  for (int i = 0; i < 3; i++) void'(send_inval(0, {$urandom, $urandom}, 0, 0, 0, 0));
  for (int i = 0; i < 4; i++) void'(send_inval(12, ring_page(12, pick(0, 127)), 0, 0, 0, 0));
  run_for(400);
  foreach (invals[i]) begin
    if (invals[i].accepted == 0) begin
      fail("RX stopped taking invalidates while the completions were held");
      break;
    end
  end
  run_for(400);
  hold_inv_ready = 0;
  settle();
endtask

// A fault answer handed over in the cycle of a sweep's clear, with a fault
// of its function already counted. It finds its request stale, as one handed
// over a cycle later does, so it neither counts as a fault nor stops the ring.
// Each round ends with the ring translating again, and its success clears the
// count before the next round.
task automatic test_sweep_fault();
  int f = 9;
  int kinds[3] = '{ANS_WCLEAR, ANS_UR, ANS_CA};
  set_timeout(4096);
  start_ring(f, 7);
  generating = 1;
  wait_ring(f, 3000);
  sweep_cpl_func = f;
  foreach (kinds[round]) begin
    lookup_t op;
    atc_inval inv[$];
    atc_tlp later[$];
    atc_tlp c = null;
    int answered = 0;
    int landed = sweep_landed;
    int stops = n_stops;
    int n = 0;

    // FIRST FAULT, AND THE RETRY'S ANSWER KEPT
    op.kind = LOOKUP_KIND_PREFETCH;
    op.func = f;
    op.page = ring_base[f] + page_t'(40 + round);
    op.from_ring = 0;
    force_answer(f, op.page, ANS_UR, pick(20, 40));
    force_answer(f, op.page, kinds[round], pick(20, 40));
    answer_hold = 1;
    lk_raw.push_back(op);
    while (c == null && n < 4000) begin
      while (held.size() > 0) begin
        atc_tlp t = held.pop_front();
        if (t.req.page != op.page) later.push_back(t);
        else if (answered++ == 0) rx_queue.push_back(t);
        else c = t;
      end
      @(negedge clk);
      n++;
    end
    if (c == null) begin
      fail("no retry after the first fault");
      answer_hold = 0;
      while (later.size() > 0) rx_queue.push_back(later.pop_front());
      continue;
    end

    // A FULL QUEUE TURNS INVALIDATES INTO PENDING BITS
    hold_inv_ready = 1;
    for (int i = 0; i < CM_INVQ_DEPTH + 2; i++)
      inv.push_back(send_inval(f, ring_base[f] + page_t'(100 + 8 * i), 0, 0, 0, 0));
    n = 0;
    while (inv[inv.size()-1].accepted == 0 && n < 2000) begin
      @(negedge clk);
      n++;
    end

    // The completion's last beat waits for the sweep. Other answers of the
    // function are kept back until then, so no success clears the count.
    sweep_cpl = c;
    rx_queue.push_back(c);
    run_for(20);
    if (dut.u_slots.fault_q[f] !== 1'b1) fail("no fault counted before the sweep");
    hold_inv_ready = 0;
    foreach (inv[i]) wait_inval(inv[i], 6000);
    answer_hold = 0;
    while (later.size() > 0) rx_queue.push_back(later.pop_front());
    while (held.size() > 0) rx_queue.push_back(held.pop_front());
    if (sweep_landed != landed + 1)
      fail($sformatf("%s answer not handed over in the cycle of the sweep's clear",
                     kinds[round] == ANS_WCLEAR ? "W-clear" : kinds[round] == ANS_UR ? "UR" : "CA"));
    sweep_cpl = null;
    wait_ring(f, 6000);
    run_for(pick(100, 300));
    if (n_stops != stops) fail("ring stopped by a completion that met the sweep's clear");
  end
  settle();
endtask

// Requests dropped by the TX arbiter: bus mastering of the function falls,
// or its ATS enable, while a request waits on the arbiter. The host then
// answers the dropped request anyway with a good translation. No request is
// open for it, so the answer is reported as unexpected and never installed,
// and the ring asks for its page again once it may.
task automatic test_withdraw();
  int f = 6;
  int rounds = 0;
  set_timeout(4096);
  start_ring(f, 8);
  generating = 1;
  wait_ring(f, 3000);
  for (int it = 0; it < 24; it++) begin
    lookup_t op;
    int n = 0;
    int dropped = txa_dropped.size();
    op.kind = LOOKUP_KIND_PREFETCH;
    op.func = f;
    op.page = ring_base[f] + page_t'(64 + it);
    op.from_ring = 0;
    lk_raw.push_back(op);
    while (on_txa.size() == 0 && n < 2000) begin
      @(negedge clk);
      n++;
    end
    if (it % 2 == 0) bm_want[f] = 0;
    else ats_want[f] = 0;
    run_for(12);
    if (txa_dropped.size() > dropped) begin
      held_req_t h = txa_dropped[txa_dropped.size()-1];
      atc_tlp t = new();
      rounds++;
      t.func = f;
      t.answer = ANS_OK;
      t.tag = h.data[CM_TD_TAG_LO+:8];
      t.beats.push_back(cpl_header(agent_id[f], rid_table[f], t.tag, ANS_OK));
      t.beats.push_back(xlat_data({$urandom, $urandom}, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0));
      rx_queue.push_back(t);
    end
    run_for(pick(40, 120));
    if (!ats_want[f]) remap_silent(f, ring_base[f]);
    bm_want[f]  = 1;
    ats_want[f] = 1;
    wait_ring(f, 6000);
    run_for(pick(50, 200));
  end
  if (rounds < 12)
    fail($sformatf("only %0d of 24 requests were dropped while they waited on the arbiter", rounds));
  $display("tb_atc withdraw: %0d dropped requests answered", rounds);
  settle();
endtask

// FLR with queued and pending invalidates.
task automatic test_flr();
  set_timeout(4096);
  start_ring(11, 7);
  start_ring(13, 7);
  generating = 1;
  wait_ring(11, 3000);
  wait_ring(13, 3000);
  for (int round = 0; round < 3; round++) begin
    hold_inv_ready = 1;
    for (int i = 0; i < 7; i++) void'(send_inval(11, ring_page(11, pick(0, 127)), 0, 0, 0, 0));
    remap_block(11, ring_page(11, ring_prod[11]), 0);
    for (int i = 0; i < 2; i++) void'(send_inval(13, ring_page(13, pick(0, 127)), 0, 0, 0, 0));
    run_for(pick(5, 60));
    flr_want[11] = 1;
    if (round == 2) begin
      ats_want[11] = 0;
      bm_want[11]  = 0;
    end
    run_for(pick(100, 300));
    if (round == 1) hold_inv_ready = 0;
    run_for(pick(100, 300));
    flr_want[11] = 0;
    ats_want[11] = 1;
    bm_want[11]  = 1;
    run_for(100);
    hold_inv_ready = 0;
    foreach (invals[i]) wait_inval(invals[i], 4000);
    wait_ring(11, 4000);
  end
  settle();
endtask

// ATS enable falls and rises while the host moves the ring's pages (R2).
task automatic test_ats();
  int f = 14;
  set_timeout(4096);
  retire_min = 10;
  retire_max = 60;
  start_ring(f, 8);
  generating = 1;
  for (int it = 0; it < 8; it++) begin
    wait_ring(f, 4000);
    run_for(pick(50, 400));
    if (it % 2 == 1) begin
      lookup_t op;
      op.kind = LOOKUP_KIND_PREFETCH;
      op.func = f;
      op.page = ring_base[f] + 1000;
      op.from_ring = 0;
      force_answer(f, op.page, ANS_OK, pick(100, 300));
      lk_raw.push_back(op);
      run_for(pick(10, 40));
    end
    ats_want[f] = 0;
    run_for(pick(3, 30));
    for (int i = 0; i < 3; i++) begin
      lookup_t op;
      op.kind = pick(0, 1);
      op.func = f;
      op.page = ring_page(f, ring_prod[f]);
      op.from_ring = 0;
      lk_raw.push_back(op);
    end
    for (int p = 0; p < ring_pages[f]; p += BLOCK_PAGES) remap_silent(f, ring_base[f] + page_t'(p));
    remap_silent(f, ring_base[f] + page_t'(ring_pages[f] - 1));
    run_for(pick(20, 300));
    ats_want[f] = 1;
  end
  wait_ring(f, 4000);
  settle();
endtask

// 32 rings cycling through their pages fill the cache with current and
// next pages (DR10), so every page crossing costs one request.
task automatic test_dr10();
  longint entries = 0;
  longint requests = 0;
  longint prefetches = 0;
  longint probe_misses = 0;
  set_timeout(4096);
  answer_pct = '{100, 0, 0, 0, 0, 0};
  lat_min = 20;
  lat_max = 80;
  long_pct = 0;
  u_pct = 0;
  lookup_pct = 100;
  retire_min = 1;
  retire_max = 10;
  req_ready_pct = 90;
  for (int f = 1; f <= CM_NVF; f++) start_ring(f, 8);
  generating = 1;
  run_for(cycles_max);
  settle();
  for (int f = 1; f <= CM_NVF; f++) begin
    longint crossings = ring_entries[f] / CM_PAGE_ENTRIES;
    if (ring_final_misses[f] != 0 || ring_requests[f] > crossings + 2) begin
      fail($sformatf(
           "ring %0d thrashed: %0d final misses, %0d requests for %0d page crossings",
           f,
           ring_final_misses[f],
           ring_requests[f],
           crossings
           ));
    end
    if (ring_entries[f] < 2 * CM_PAGE_ENTRIES * ring_pages[f]) begin
      fail($sformatf("ring %0d wrote only %0d entries", f, ring_entries[f]));
    end
    requests += ring_requests[f];
    prefetches += ring_prefetches[f];
    probe_misses += ring_probe_misses[f];
    entries += ring_entries[f];
  end
  $display("tb_atc dr10: %0d entries, %0d requests, %0d prefetches, %0d probe misses", entries,
           requests, prefetches, probe_misses);
endtask

// MAIN
initial begin
  host = new();
  if (!$value$plusargs("TEST=%s", test)) test = "random";
  if (!$value$plusargs("CYCLES=%d", cycles_max)) cycles_max = 30000;
  if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = cycles_max + 200000;

  timeout_cycles = CM_ATC_TIMEOUT_DEF;
  req_ready_pct = 70;
  inv_ready_pct = 60;
  rx_beat_pct = 80;
  lookup_pct = 70;
  retire_min = 1;
  retire_max = 40;
  lat_min = 8;
  lat_max = 300;
  long_pct = 3;
  answer_pct = '{82, 4, 3, 3, 4, 4};
  s_pct = 25;
  u_pct = 8;
  pass_pct = 30;
  event_gap = 0;
  for (int f = 0; f < CM_NFUNC; f++) begin
    rid_table[f]  = 16'($urandom);
    agent_id[f]   = 16'($urandom);
    ring_pages[f] = 1;
  end
  case (test)
    "random": begin
      random_events = 1;
      event_gap = 150;
    end
    "random_reset": begin
      random_events = 1;
      event_gap = 150;
      with_resets = 1;
    end
    "regs", "p1", "p2", "late", "fault", "sweep", "sweep_fault", "withdraw", "flr", "ats", "dr10": begin
      answer_pct = '{100, 0, 0, 0, 0, 0};
      long_pct   = 0;
    end
    default: $fatal(1, "unknown test %s", test);
  endcase

  clear_models();
  repeat (4) @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(negedge clk);

  case (test)
    "regs": test_regs();
    "p1": test_p1();
    "p2": test_p2();
    "late": test_late();
    "fault": test_fault();
    "sweep": test_sweep();
    "sweep_fault": test_sweep_fault();
    "withdraw": test_withdraw();
    "flr": test_flr();
    "ats": test_ats();
    "dr10": test_dr10();
    default: test_random();
  endcase

  $display("tb_atc %s: %0d answers, %0d hits, %0d final hits, %0d requests, %0d completions", test,
           n_answers, n_hits, n_final_hits, n_reqs, n_cpls);
  $display("tb_atc %s: %0d unexpected, %0d reported, %0d stale, %0d late, %0d faults, %0d stops",
           test, n_unexp, n_reports, n_stale, n_late, n_faults, n_stops);
  $display("tb_atc %s: %0d invalidates, %0d completions, %0d drain checks, %0d hit checks", test,
           n_invals, n_inv_cpls, n_drain_checks, n_dead_checks);
  $display("tb_atc %s: %0d resets, %0d timed-out slots reused, most invalidates open %0d", test,
           n_resets, n_slot_reuse, invals_open_max);
  $display("tb_atc %s: %0d requests dropped on the TX arbiter", test, n_req_drops);
  if (n_answers == 0 || n_reqs == 0) fail("no lookups answered or no requests sent");
  if (errors != 0) $fatal(1, "tb_atc %s: FAILED with %0d errors", test, errors);
  $display("tb_atc %s: PASSED", test);
  $finish;
end

// WATCHDOG
initial begin
  #1;
  while (cycle < watchdog) @(posedge clk);
  $fatal(1, "tb_atc: watchdog after %0d cycles", watchdog);
end
