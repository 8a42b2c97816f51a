function automatic int slots_held();
  int n = 0;
  for (int s = 0; s < CM_ATC_SLOTS; s++) begin
    if (slot_req[s] != null && (slot_req[s].state <= REQ_STALE ||
          (slot_req[s].state == REQ_TIMED_OUT && cycle < slot_req[s].quarantine_end)))
      n++;
  end
  return n;
endfunction

// REGISTER BUS
function automatic bit atc_register(int func, bit [15:0] addr);
  if (func != 0) return 0;
  return addr >= CM_ATC_TIMEOUT && addr <= CM_ATC_SWEEPS && addr[1:0] == 2'b00;
endfunction

function automatic void monitor_rb();
  if (rb_pipe[1].active) begin
    bit want = atc_register(rb_pipe[1].func, rb_pipe[1].addr);
    if (atc_rb_hit !== want) begin
      fail($sformatf(
           "register %h of function %0d: hit %b, expected %b",
           rb_pipe[1].addr,
           rb_pipe[1].func,
           atc_rb_hit,
           want
           ));
    end
    rb_result[rb_pipe_serial[1]] = atc_rb_rdata;
    rb_hit_result[rb_pipe_serial[1]] = atc_rb_hit;
    if (want && rb_pipe[1].write && rb_pipe[1].addr == CM_ATC_TIMEOUT) begin
      bit [31:0] merged = 32'(timeout_cycles);
      for (int b = 0; b < 4; b++) begin
        if (rb_pipe[1].be[b]) merged[8*b+:8] = rb_pipe[1].wdata[8*b+:8];
      end
      merged = merged & 32'hF_FFFF;
      if (merged < CM_ATC_TIMEOUT_MIN) merged = CM_ATC_TIMEOUT_MIN;
      timeout_cycles = int'(merged);
    end
    if (want && !rb_pipe[1].write && rb_pipe[1].addr == CM_ATC_TIMEOUT &&
          atc_rb_rdata !== 32'(timeout_cycles)) begin
      fail($sformatf("ATC_TIMEOUT reads %h, expected %h", atc_rb_rdata, timeout_cycles));
    end
  end else if (atc_rb_hit !== 1'b0) begin
    fail("register hit with no access");
  end
  if (atc_rb_hit !== 1'b1 && atc_rb_rdata !== 32'd0) fail("read data without a hit");
  rb_pipe[1] = rb_pipe[0];
  rb_pipe_serial[1] = rb_pipe_serial[0];
  rb_pipe[0].active = 0;
endfunction

// LOOKUP ANSWERS
function automatic void number_write(int func, page_t page, atc_xlat source);
  atc_write w = new();
  if (atc_dma_an_seq !== 8'(write_next)) begin
    fail(
        $sformatf(
        "final hit of function %0d numbered %0d, expected %0d", func, atc_dma_an_seq, 8'(write_next)
        ));
  end
  w.index = write_next++;
  w.func = func;
  w.page = page;
  w.xlat = source;
  w.numbered = cycle;
  w.retire_at = cycle + pick(retire_min, retire_max);
  if (!ring_enabled[func] || !ats_want[func] || !bm_want[func] || flr_want[func]) begin
    w.retire_at = cycle;
  end
  writes.push_back(w);
  n_final_hits++;
endfunction

function automatic void ring_answer(lookup_t op, bit hit);
  int f = op.func;
  if (ring_flight[f] > 0) ring_flight[f]--;
  if (!ring_enabled[f]) return;
  case (op.kind)
    LOOKUP_KIND_PROBE: begin
      if (hit) begin
        ring_ok[f] = 1;
        ring_need_probe[f] = 0;
      end else begin
        ring_ok[f] = 0;
        ring_wait_pulse[f] = 1;
        ring_probe_misses[f]++;
      end
    end
    LOOKUP_KIND_FINAL: begin
      if (hit) begin
        ring_prod[f]++;
        ring_entries[f]++;
        if (ring_prod[f] % CM_PAGE_ENTRIES == CM_PAGE_ENTRIES / 2) begin
          ring_prefetch[f] = 1;
          ring_prefetch_page[f] = ring_page(f, ring_prod[f] + CM_PAGE_ENTRIES / 2);
        end
        if (ring_prod[f] % CM_PAGE_ENTRIES == 0) begin
          ring_need_probe[f] = 1;
          ring_ok[f] = 0;
        end
      end else begin
        ring_ok[f] = 0;
        ring_need_probe[f] = 1;
        ring_final_misses[f]++;
      end
    end
    default: ;
  endcase
endfunction

// A miss must start a request unless one for the page is outstanding, bus
// mastering is off, or the page was installed or asked for in these cycles.
function automatic bit request_due(int f, lookup_t op);
  key_t k = make_key(f, op.page);
  if (!ats_high_through(f, 0, 2) || !bm_high_through(f, 0, 2)) return 0;
  if (flr_want[f] || ctl_flr_busy[f] || find_awaiting(f, op.page) != null) return 0;
  if (last_cpl_at.exists(k) && last_cpl_at[k] >= cycle - 8) return 0;
  return !(last_req_at.exists(k) && last_req_at[k] >= op.accepted - 2);
endfunction

function automatic void check_answer(lookup_t op);
  int f = op.func;
  bit ats_low = ats_low_through(f, 0, 2);
  n_answers++;
  if (!atc_dma_an_hit) begin
    c_misses++;
    last_miss_at[f] = cycle;
    if (request_due(f, op)) begin
      exp_miss.push_back('{func: f, page: op.page, held: slots_held(),
                         due: cycle + 2 * timeout_cycles + RETRY_SLACK + 600});
    end
  end else begin
    n_hits++;
    if (ats_low) fail($sformatf("hit for function %0d while its ATS enable is low", f));
    if (op.kind != LOOKUP_KIND_PREFETCH) begin
      bit dead_only;
      atc_xlat source = hit_source(
          f, op.page, atc_dma_an_addr, atc_dma_an_untr, op.accepted, dead_only
      );
      n_dead_checks++;
      if (source == null) begin
        fail($sformatf(
             "hit of function %0d page %h gives %h untr %b, %s",
             f,
             op.page,
             atc_dma_an_addr,
             atc_dma_an_untr,
             dead_only ? "a translation already cleared" : "which the host never gave"
             ));
      end
      if (op.kind == LOOKUP_KIND_FINAL) number_write(f, op.page, source);
    end
  end
  if (op.from_ring) ring_answer(op, atc_dma_an_hit);
endfunction

function automatic void monitor_lookup();
  bit due;
  if (lk_busy && atc_dma_lk_ready) begin
    lk_cur.accepted = cycle;
    lk_flight.push_back(lk_cur);
    looked_up[make_key(lk_cur.func, lk_cur.page)] = 1;
    lk_busy = 0;
  end
  while (lk_flight.size() > 0 && lk_flight[0].accepted < cycle - ANSWER_DELAY) begin
    fail($sformatf("no answer two cycles after the lookup taken at cycle %0d", lk_flight[0].accepted
         ));
    if (lk_flight[0].from_ring && ring_flight[lk_flight[0].func] > 0) begin
      ring_flight[lk_flight[0].func]--;
    end
    void'(lk_flight.pop_front());
  end
  due = lk_flight.size() > 0 && lk_flight[0].accepted == cycle - ANSWER_DELAY;
  if (atc_dma_an_valid !== due) begin
    if (atc_dma_an_valid === 1'b1) fail("answer with no lookup taken two cycles before");
  end else if (due) begin
    check_answer(lk_flight.pop_front());
  end
endfunction

// RX STREAM
function automatic void completion_handover(atc_tlp t);
  int f = t.func;
  bit [7:0] tag = t.tag;
  atc_req r = slot_req[tag[2:0]];
  bit match;
  bit maybe;
  n_cpls++;
  match = r != null && r.state <= REQ_STALE && r.gen == int'(tag[7:3]) && r.func == f;
  if (r != null) last_cpl_at[make_key(r.func, r.page)] = cycle;
  if (t.answer == ANS_LATE) n_late++;
  if (!match) begin
    // A late completion that finds its slot still held for it matches a
    // request the cache knows, so the report is left open for it.
    bit quarantined = r != null && r.state == REQ_TIMED_OUT && r.gen == int'(tag[7:3]) &&
          r.func == f;
    exp_err.push_back('{func: f, hdr: t.beats[0], due: cycle + REPORT_SLACK,
                      optional: quarantined});
    if (!quarantined) c_unexp_min++;
    c_unexp_max++;
    n_unexp++;
    if (quarantined) r.quarantine_end = cycle;
    return;
  end
  if (r.state == REQ_STALE) begin
    r.state = REQ_DONE;
    c_unexp_min++;
    c_unexp_max++;
    n_stale++;
    return;
  end
  maybe   = (r.state == REQ_MAYBE_STALE) || near_fall(f);
  r.state = REQ_DONE;
  if (maybe) c_unexp_max++;
  if (t.answer == ANS_OK || t.answer == ANS_LATE) begin
    atc_xlat x = new();
    key_t k = make_key(f, r.page);
    x.func = f;
    x.page = r.page;
    x.addr = t.addr;
    x.untr = t.untr;
    x.rx_index = rx_index;
    x.version = t.version;
    x.ats_epoch = r.ats_epoch;
    x.flr_epoch = r.flr_epoch;
    if (dead_below.exists(k) && t.version < dead_below[k]) begin
      x.dead = 1;
      x.dead_at = cycle;
    end
    xlats.push_back(x);
    if (maybe) begin
      maybe_fill[f].push_back(cycle);
      if (fault_state[f] == FC_ONE) fault_state[f] = FC_UNKNOWN;
    end else begin
      exp_fill[f].push_back(cycle);
      fault_state[f] = FC_NONE;
    end
  end else begin
    fault_event(r, (t.answer == ANS_WCLEAR) ? 4 : (t.answer == ANS_UR) ? 5 : 6, !maybe);
  end
endfunction

// The fall and a completion handed over a few cycles before it may meet
// inside the cache in either order.
function automatic bit near_fall(int f);
  return (ats_fall_at[f] != 0 && cycle - ats_fall_at[f] <= FALL_SLACK) ||
        (flr_at[f] != 0 && cycle - flr_at[f] <= FALL_SLACK);
endfunction

function automatic void loosen_fills(int f);
  while (exp_fill[f].size() > 0 && exp_fill[f][exp_fill[f].size()-1] >= cycle - FALL_SLACK) begin
    maybe_fill[f].push_back(exp_fill[f].pop_back());
    c_unexp_max++;
  end
endfunction

function automatic void inval_handover(atc_inval inv);
  inv.accepted = cycle;
  inv.rx_index = rx_index;
  invals_open++;
  inval_total++;
  n_invals++;
  if (invals_open > invals_open_max) invals_open_max = invals_open;
  inv.sweep = invals_open > CM_INVQ_DEPTH;
  stale_function(inv.func, inv.sweep, inv.base, inv.log2, cycle, invals_open == 1);
endfunction

function automatic void monitor_rx();
  if (!rx_busy) return;
  if (atc_rxd_ready === 1'b1) begin
    rx_busy  = 0;
    rx_stall = 0;
    rx_beat++;
    if (rx_beat == rx_cur.beats.size()) begin
      rx_index++;
      if (rx_cur.inval) inval_handover(rx_cur.inv);
      else completion_handover(rx_cur);
      rx_cur  = null;
      rx_beat = 0;
    end
  end else begin
    rx_stall++;
    if (rx_cur.inval && rx_stall == INVAL_STALL_MAX + 1) begin
      fail($sformatf("invalidate request held off for more than %0d cycles", INVAL_STALL_MAX));
    end
  end
endfunction

// TRANSLATION REQUESTS
function automatic void request_sent(bit [127:0] d);
  int f = int'(d[CM_TD_FUNC_LO+:CM_FUNC_W]);
  bit [9:0] tag = d[CM_TD_TAG_LO+:10];
  bit [63:0] addr = d[CM_TD_ADDR_LO+:64];
  page_t page = addr[63:12];
  int slot = int'(tag[CM_ATC_SLOT_W-1:0]);
  int gen = int'(tag[7:CM_ATC_SLOT_W]);
  key_t k = make_key(f, page);
  atc_req r;
  atc_req old;
  n_reqs++;
  c_reqs++;
  if (f >= CM_NFUNC) begin
    fail($sformatf("translation request for function %0d", f));
    return;
  end
  ring_requests[f]++;
  if (tag[9:8] != 2'b00) fail("translation request tag above bit 7");
  if (d[CM_TD_LEN_LO+:10] != 10'd2) fail("translation request length not 2 DW");
  if (addr[11:0] != 12'd0) fail("translation request address not page aligned");
  if (!looked_up.exists(k)) begin
    fail($sformatf("request for function %0d page %h, which was never looked up", f, page));
  end
  old = find_awaiting(f, page);
  if (old != null && old.state == REQ_LIVE) begin
    fail($sformatf("second request for function %0d page %h while one is outstanding", f, page));
  end
  if (slot_req[slot] != null) begin
    old = slot_req[slot];
    if (old.state <= REQ_STALE) begin
      fail($sformatf("slot %0d reused while its request is outstanding", slot));
    end else if (old.state == REQ_TIMED_OUT) begin
      n_slot_reuse++;
      if (cycle < old.quarantine_end - TIMEOUT_SLACK) begin
        fail($sformatf(
             "slot %0d reused %0d cycles after its timeout, before its late completion",
             slot,
             cycle - old.timeout_at
             ));
      end
    end
  end
  if (slot_used[slot] && gen == slot_gen[slot]) begin
    fail($sformatf("slot %0d sent again with the same generation %0d", slot, gen));
  end
  r = new();
  r.func = f;
  r.page = page;
  r.slot = slot;
  r.gen = gen;
  r.sent = cycle;
  r.timeout_at = cycle + timeout_cycles;
  r.state = REQ_LIVE;
  r.ats_epoch = ats_epoch[f];
  r.flr_epoch = flr_epoch[f];
  r.retry = (fault_state[f] == FC_ONE);
  if (!ats_high_through(f, 0, 3) || flr_want[f] || ctl_flr_busy[f]) r.state = REQ_MAYBE_STALE;
  foreach (invals[i]) begin
    if (invals[i].func == f && invals[i].accepted != 0 && !invals[i].done &&
          (invals[i].sweep || in_range(
            page, invals[i].base, invals[i].log2
        ))) begin
      r.state = REQ_MAYBE_STALE;
    end
  end
  slot_req[slot]  = r;
  slot_gen[slot]  = gen;
  slot_used[slot] = 1;
  reqs.push_back(r);
  last_req_at[k] = cycle;
  for (int i = exp_retry.size() - 1; i >= 0; i--) begin
    if (exp_retry[i].func == f && exp_retry[i].page == page) begin
      if (cycle - fault_edge[f] > retry_delay_max) retry_delay_max = int'(cycle - fault_edge[f]);
      exp_retry.delete(i);
    end
  end
  for (int i = exp_miss.size() - 1; i >= 0; i--) begin
    if (exp_miss[i].func == f && exp_miss[i].page == page) exp_miss.delete(i);
  end
  agent_request(r);
endfunction

// A request dropped by the TX arbiter never reaches the host, which the
// model took it to at once. The arbiter reports it within 4 cycles, before
// any answer is built, so the answer is taken back here. The cache frees
// the slot and pulses the function as cleared, so its ring asks again and
// no retry or request is owed for the page.
function automatic void request_dropped(held_req_t h);
  atc_req r = h.req;
  int f = r.func;
  n_req_drops++;
  txa_dropped.push_back(h);
  c_reqs--;
  r.state = REQ_DONE;
  for (int i = answers.size() - 1; i >= 0; i--) begin
    if (answers[i].req == r) begin
      if (answers[i].answer != ANS_OK && answers[i].answer != ANS_LATE) agent_faulting[f]--;
      answers.delete(i);
      answer_at.delete(i);
    end
  end
  clear_cause_until[f] = cycle + 2 * PULSE_SLACK;
  for (int i = exp_retry.size() - 1; i >= 0; i--)
    if (exp_retry[i].func == f && exp_retry[i].page == r.page) exp_retry.delete(i);
  for (int i = exp_miss.size() - 1; i >= 0; i--)
    if (exp_miss[i].func == f && exp_miss[i].page == r.page) exp_miss.delete(i);
endfunction

function automatic void drive_txa();
  txa_atc_req_done <= 1'b0;
  foreach (on_txa[i]) begin
    int f = int'(on_txa[i].data[CM_TD_FUNC_LO+:CM_FUNC_W]);
    if (f < CM_NFUNC && (!bm_want[f] || !ats_want[f] || flr_want[f])) on_txa[i].lost = 1;
  end
  if (on_txa.size() > 0 && on_txa[0].due <= cycle) begin
    held_req_t h = on_txa.pop_front();
    txa_atc_req_done <= 1'b1;
    txa_atc_req_sent <= !h.lost;
    txa_atc_req_func <= h.data[CM_TD_FUNC_LO+:CM_FUNC_W];
    txa_atc_req_tag  <= h.data[CM_TD_TAG_LO+:10];
    if (h.lost) request_dropped(h);
  end
endfunction

function automatic void monitor_req();
  if (atc_txa_req_valid === 1'b1) begin
    if (req_prev_valid && atc_txa_req_data !== req_prev_data) begin
      fail("translation request changed before it was taken");
    end
    if (!req_prev_valid) begin
      int f = int'(atc_txa_req_data[CM_TD_FUNC_LO+:CM_FUNC_W]);
      if (f < CM_NFUNC && !bm_seen[0][f] && !bm_seen[1][f] && !bm_seen[2][f] &&
            !bm_seen[3][f]) begin
        fail($sformatf("translation request of function %0d while bus mastering is off", f));
      end
    end
    if (atc_txa_req_sop !== 1'b1 || atc_txa_req_eop !== 1'b1) begin
      fail("translation request is not a single descriptor beat");
    end
  end else if (req_prev_valid) begin
    fail("translation request withdrawn before it was taken");
  end
  if (atc_txa_req_valid === 1'b1 && txa_atc_req_ready) begin
    held_req_t h;
    request_sent(atc_txa_req_data);
    h.data = atc_txa_req_data;
    h.req  = slot_req[int'(atc_txa_req_data[CM_TD_TAG_LO+:CM_ATC_SLOT_W])];
    h.due  = cycle + pick(1, 4);
    if (h.due <= txa_last_due) h.due = txa_last_due + 1;
    h.lost = 0;
    txa_last_due = h.due;
    on_txa.push_back(h);
    req_prev_valid = 0;
  end else begin
    req_prev_valid = (atc_txa_req_valid === 1'b1);
    req_prev_data  = atc_txa_req_data;
  end
endfunction

// INVALIDATE COMPLETIONS
function automatic bit covers(atc_inval inv, atc_xlat x);
  if (x.func != inv.func || !in_range(x.page, inv.base, inv.log2)) return 0;
  if (x.rx_index < inv.rx_index) return 1;
  return inv.remap && block_of(x.page) == block_of(inv.base) && x.version < inv.version;
endfunction

function automatic void inval_offered(bit [127:0] d);
  int f = int'(d[CM_PD_FUNC_LO+:CM_FUNC_W]);
  bit [31:0] vector = d[CM_PD_ITAG_LO+:32];
  int itag = -1;
  atc_inval inv = null;
  bit dest_ok = 0;
  n_inv_cpls++;
  if (d[CM_PD_KIND] !== 1'b1) fail("invalidate completion descriptor is not a message");
  if (d[CM_PD_CC_LO+:3] !== 3'd1) fail("invalidate completion count is not 1");
  if (!$onehot(vector)) begin
    fail($sformatf("invalidate completion ITag vector %h is not one ITag", vector));
    return;
  end
  for (int t = 0; t < CM_NITAG; t++) if (vector[t]) itag = t;
  foreach (invals[i]) begin
    if (invals[i].func == f && invals[i].itag == itag && invals[i].accepted != 0 && !invals[i].done)
      inv = invals[i];
  end
  if (inv == null) begin
    fail($sformatf("invalidate completion of function %0d ITag %0d with none outstanding", f, itag
         ));
    return;
  end
  foreach (invals[i]) begin
    if (invals[i].func == f && invals[i].accepted >= inv.accepted &&
          invals[i].accepted != 0 && invals[i].agent_id == d[CM_PD_DEST_LO+:16])
      dest_ok = 1;
  end
  if (!dest_ok) begin
    fail($sformatf(
         "invalidate completion of function %0d ITag %0d goes to %h, expected %h",
         f,
         itag,
         d[CM_PD_DEST_LO+:16],
         inv.agent_id
         ));
  end
  if (!inv.sweep) begin
    foreach (invals[i]) begin
      if (invals[i].accepted != 0 && invals[i].accepted < inv.accepted && !invals[i].done &&
          !invals[i].sweep) begin
        fail($sformatf(
             "invalidate completion of function %0d ITag %0d ahead of an older one", f, itag));
        break;
      end
    end
  end
  if (!inv.clear_seen) begin
    fail($sformatf("invalidate completion of function %0d ITag %0d with no clear pulse", f, itag));
  end

  // every write that used a cleared translation has retired
  n_drain_checks++;
  foreach (writes[i]) begin
    if (writes[i].xlat != null && covers(inv, writes[i].xlat)) begin
      fail($sformatf(
           "invalidate completion of function %0d ITag %0d before write %0d retired",
           f,
           itag,
           writes[i].index
           ));
    end
  end
  foreach (xlats[i]) begin
    if (covers(inv, xlats[i]) && !xlats[i].dead) begin
      xlats[i].dead = 1;
      xlats[i].dead_at = cycle;
    end
  end
  if (inv.remap) begin
    for (longint p = 0; p < (longint'(1) << inv.log2); p++) begin
      key_t k = make_key(f, inv.base + page_t'(p));
      if (!dead_below.exists(k) || dead_below[k] < inv.version) dead_below[k] = inv.version;
    end
    host.inval_busy[make_key(f, block_of(inv.base))] = 0;
  end
  inv.done = 1;
  invals_open--;
  clear_cause_until[f] = cycle + PULSE_SLACK;
endfunction

function automatic void monitor_inv();
  if (atc_txa_inv_valid === 1'b1) begin
    if (inv_prev_valid && atc_txa_inv_data !== inv_prev_data) begin
      fail("invalidate completion changed before it was taken");
    end
    if (atc_txa_inv_sop !== 1'b1 || atc_txa_inv_eop !== 1'b1) begin
      fail("invalidate completion is not a single descriptor beat");
    end
    if (!inv_prev_valid) inval_offered(atc_txa_inv_data);
  end else if (inv_prev_valid) begin
    fail("invalidate completion withdrawn before it was taken");
  end
  if (atc_txa_inv_valid === 1'b1 && txa_atc_inv_ready) begin
    int f = int'(atc_txa_inv_data[CM_PD_FUNC_LO+:CM_FUNC_W]);
    bit [31:0] vector = atc_txa_inv_data[CM_PD_ITAG_LO+:32];
    c_invals++;
    for (int t = 0; t < CM_NITAG; t++) begin
      if (vector[t] && f < CM_NFUNC) itag_busy[f][t] = 0;
    end
    inv_prev_valid = 0;
  end else begin
    inv_prev_valid = (atc_txa_inv_valid === 1'b1);
    inv_prev_data  = atc_txa_inv_data;
  end
endfunction

// REPORTS AND PULSES
// With one invalidate open and no other cause of a clear about, the pulse is
// its clear, and later lookups must miss the pages it covers.
function automatic bit lone_clear(int f);
  if (invals_open != 1) return 0;
  if (ats_fall_at[f] != 0 && cycle - ats_fall_at[f] < 64) return 0;
  return !(flr_at[f] != 0 && cycle - flr_at[f] < 64);
endfunction

function automatic void kill_covered(atc_inval inv);
  foreach (xlats[i]) begin
    if (covers(inv, xlats[i]) && !xlats[i].dead) begin
      xlats[i].dead = 1;
      xlats[i].dead_at = cycle;
    end
  end
endfunction

function automatic bit clear_explained(int f);
  if (cycle <= clear_cause_until[f] || flr_want[f] || ctl_flr_busy[f]) return 1;
  foreach (invals[i])
  if (invals[i].func == f && invals[i].accepted != 0 && !invals[i].done) return 1;
  return 0;
endfunction

function automatic void stop_ring(int f, bit restart);
  ring_enabled[f] = 0;
  ring_flight[f]  = 0;
  foreach (writes[i]) if (writes[i].func == f) writes[i].retire_at = cycle;
  ring_restart_at[f] = (restart && ring_auto[f] && generating) ? cycle + pick(200, 1500) : 0;
endfunction

function automatic void monitor_events();
  if (atc_ctl_err_valid === 1'b1) begin
    int found = -1;
    n_reports++;
    foreach (exp_err[i]) begin
      if (found < 0 && atc_ctl_err_func === 6'(exp_err[i].func) &&
            atc_ctl_err_hdr === exp_err[i].hdr)
        found = i;
    end
    if (found < 0) begin
      fail($sformatf(
           "unexpected-completion report for function %0d header %h matches no completion",
           atc_ctl_err_func,
           atc_ctl_err_hdr
           ));
    end else begin
      for (int i = 0; i < found; i++) begin
        if (!exp_err[0].optional) begin
          fail($sformatf("report for function %0d came out of order", exp_err[0].func));
        end
        void'(exp_err.pop_front());
      end
      void'(exp_err.pop_front());
    end
  end

  for (int f = 0; f < CM_NFUNC; f++) begin
    if (atc_dma_fill[f] === 1'b1) begin
      while (exp_fill[f].size() > 0 && exp_fill[f][0] < cycle - PULSE_SLACK)
      void'(exp_fill[f].pop_front());
      while (maybe_fill[f].size() > 0 && maybe_fill[f][0] < cycle - PULSE_SLACK) begin
        void'(maybe_fill[f].pop_front());
      end
      if (exp_fill[f].size() > 0) void'(exp_fill[f].pop_front());
      else if (maybe_fill[f].size() > 0) void'(maybe_fill[f].pop_front());
      else fail($sformatf("fill pulse of function %0d with no translation installed", f));
      ring_wait_pulse[f] = 0;
    end
    if (atc_dma_clear[f] === 1'b1) begin
      if (!clear_explained(f)) begin
        fail($sformatf(
             {
               "clear pulse of function %0d with no invalidation, ATS fall or FLR ",
               "(last timeout %0d, last miss %0d, slots held %0d)"
             },
             f,
             last_timeout_at[f],
             last_miss_at[f],
             slots_held()
             ));
      end
      foreach (invals[i]) begin
        if (invals[i].func != f || invals[i].accepted == 0 || invals[i].clear_seen) continue;
        invals[i].clear_seen = 1;
        if (lone_clear(f)) kill_covered(invals[i]);
      end
      clear_due[f] = 0;
      ring_need_probe[f] = 1;
      ring_ok[f] = 0;
      ring_wait_pulse[f] = 0;
    end
  end

  if (atc_dma_stop_valid === 1'b1) begin
    int f = int'(atc_dma_stop_func);
    int found = -1;
    n_stops++;
    foreach (exp_stop[i]) if (exp_stop[i].func == f && found < 0) found = i;
    if (f >= CM_NFUNC) begin
      fail($sformatf("stop for function %0d", f));
    end else if (found >= 0) begin
      if (atc_dma_stop_cause !== 3'(exp_stop[found].cause) ||
            atc_dma_stop_page !== exp_stop[found].page) begin
        fail($sformatf(
             "stop of function %0d cause %0d page %h, expected cause %0d page %h",
             f,
             atc_dma_stop_cause,
             atc_dma_stop_page,
             exp_stop[found].cause,
             exp_stop[found].page
             ));
      end
      exp_stop.delete(found);
    end else if (!(fault_state[f] == FC_UNKNOWN && cycle - fault_edge[f] < 4 * REPORT_SLACK &&
                     atc_dma_stop_cause >= 3'd4)) begin
      fail($sformatf("stop of function %0d cause %0d with no second fault", f, atc_dma_stop_cause));
    end
    if (f < CM_NFUNC) begin
      fault_state[f] = FC_UNKNOWN;
      cancel_expectations(f);
      stop_ring(f, 1);
    end
  end
endfunction

// TIMERS OF THE MODEL
function automatic void model_timers();
  foreach (reqs[i]) begin
    if (reqs[i].state <= REQ_STALE && cycle >= reqs[i].timeout_at) begin
      int was = reqs[i].state;
      reqs[i].state = REQ_TIMED_OUT;
      reqs[i].quarantine_end = cycle + timeout_cycles;
      last_timeout_at[reqs[i].func] = cycle;
      fault_event(reqs[i], 7, was == REQ_LIVE);
    end
  end
  for (int i = reqs.size() - 1; i >= 0; i--) begin
    if (reqs[i].state == REQ_DONE ||
          (reqs[i].state == REQ_TIMED_OUT && reqs[i].quarantine_end < cycle - timeout_cycles)) begin
      reqs.delete(i);
    end
  end
  for (int i = exp_retry.size() - 1; i >= 0; i--) begin
    if (exp_retry[i].due < cycle) begin
      fail($sformatf(
           "no retry of function %0d page %h after a fault", exp_retry[i].func, exp_retry[i].page));
      exp_retry.delete(i);
    end
  end
  for (int i = exp_miss.size() - 1; i >= 0; i--) begin
    if (exp_miss[i].due < cycle) begin
      fail($sformatf(
           "no translation request after a miss of function %0d page %h (%0d slots held)",
           exp_miss[i].func,
           exp_miss[i].page,
           exp_miss[i].held
           ));
      exp_miss.delete(i);
    end
  end
  if (exp_err.size() > 0 && exp_err[0].due < cycle) begin
    if (!exp_err[0].optional) begin
      fail($sformatf("unexpected completion of function %0d was not reported", exp_err[0].func));
    end
    void'(exp_err.pop_front());
  end
  for (int i = exp_stop.size() - 1; i >= 0; i--) begin
    if (exp_stop[i].due < cycle) begin
      fail($sformatf("no stop of function %0d after its second fault in a row", exp_stop[i].func));
      exp_stop.delete(i);
    end
  end
  for (int f = 0; f < CM_NFUNC; f++) begin
    if (exp_fill[f].size() > 0 && exp_fill[f][0] < cycle - PULSE_SLACK) begin
      fail($sformatf("no fill pulse of function %0d after an installed translation", f));
      void'(exp_fill[f].pop_front());
    end
    if (clear_due[f] != 0 && cycle > clear_due[f]) begin
      fail($sformatf("no clear pulse of function %0d after its ATS enable fell", f));
      clear_due[f] = 0;
    end
  end
  if (cycle % 1024 == 0) prune_xlats();
endfunction

// SIDEBAND EVENTS
function automatic bit has_live(int f);
  foreach (xlats[i]) if (xlats[i].func == f && !xlats[i].dead) return 1;
  foreach (reqs[i]) if (reqs[i].func == f && reqs[i].state <= REQ_STALE) return 1;
  return 0;
endfunction

function automatic void drop_writes(int f);
  foreach (writes[i]) if (writes[i].func == f) writes[i].retire_at = cycle;
endfunction

function automatic void sideband_events();
  for (int f = 0; f < CM_NFUNC; f++) begin
    if (ats_en[f] && !ats_want[f]) begin
      if (has_live(f)) clear_due[f] = cycle + PULSE_SLACK + 2;
      ats_fall_at[f] = cycle;
      loosen_fills(f);
      ats_epoch[f]++;
      kill_function(f, cycle + 1);
      stale_function(f, 1, '0, 0, cycle, 1);
      drop_writes(f);
      cancel_expectations(f);
      if (fault_state[f] == FC_ONE) fault_state[f] = FC_UNKNOWN;
      clear_cause_until[f] = cycle + 2 * PULSE_SLACK;
      ring_ok[f] = 0;
      ring_need_probe[f] = 1;
      ring_wait_pulse[f] = 0;
    end
    if (!ats_en[f] && ats_want[f]) begin
      ring_need_probe[f] = 1;
      ring_wait_pulse[f] = 0;
    end
    if (bus_master_en[f] && !bm_want[f]) begin
      drop_writes(f);
      cancel_expectations(f);
      if (fault_state[f] == FC_ONE) fault_state[f] = FC_UNKNOWN;
    end
    if (!bus_master_en[f] && bm_want[f]) begin
      ring_need_probe[f] = 1;
      ring_wait_pulse[f] = 0;
      ring_ok[f] = 0;
    end
    if (!ctl_flr_busy[f] && flr_want[f]) begin
      flr_at[f] = cycle;
      loosen_fills(f);
      flr_epoch[f]++;
      kill_function(f, cycle + 4);
      stale_function(f, 1, '0, 0, cycle, 1);
      cancel_expectations(f);
      if (fault_state[f] == FC_ONE) fault_state[f] = FC_UNKNOWN;
      stop_ring(f, 0);
    end
    if (ctl_flr_busy[f] && !flr_want[f]) begin
      clear_cause_until[f] = cycle + 2 * PULSE_SLACK;
      if (ring_auto[f] && generating) ring_restart_at[f] = cycle + pick(20, 200);
    end
  end
endfunction

// DRIVERS
function automatic bit ring_can_look(int f);
  return ring_enabled[f] && ats_want[f] && ats_en[f] && bm_want[f] && bus_master_en[f] &&
        !flr_want[f] && !ctl_flr_busy[f];
endfunction

function automatic bit engine_pick(output lookup_t op);
  for (int n = 1; n <= CM_NFUNC; n++) begin
    int f = (lk_rr + n) % CM_NFUNC;
    if (!ring_can_look(f)) continue;
    op.func = f;
    op.from_ring = 1;
    if (ring_prefetch[f]) begin
      op.kind = LOOKUP_KIND_PREFETCH;
      op.page = ring_prefetch_page[f];
      ring_prefetch[f] = 0;
      ring_prefetches[f]++;
    end else if (ring_need_probe[f]) begin
      if (ring_wait_pulse[f] || ring_flight[f] != 0) continue;
      op.kind = LOOKUP_KIND_PROBE;
      op.page = ring_page(f, ring_prod[f]);
    end else if (ring_ok[f]) begin
      if (ring_flight[f] >= LOOKUPS_PER_RING || writes.size() >= WRITES_MAX) continue;
      if (ring_page(f, ring_prod[f] + ring_flight[f]) != ring_page(f, ring_prod[f])) continue;
      op.kind = LOOKUP_KIND_FINAL;
      op.page = ring_page(f, ring_prod[f]);
    end else begin
      continue;
    end
    ring_flight[f]++;
    lk_rr = f;
    return 1;
  end
  return 0;
endfunction

function automatic void drive_lookup(bit allow);
  if (!lk_busy) begin
    lookup_t op;
    if (lk_raw.size() > 0) begin
      lk_cur  = lk_raw.pop_front();
      lk_busy = 1;
    end else if (allow && chance(lookup_pct) && engine_pick(op)) begin
      lk_cur  = op;
      lk_busy = 1;
    end
  end
  dma_atc_lk_valid <= lk_busy;
  dma_atc_lk_kind  <= lk_busy ? 2'(lk_cur.kind) : 2'd0;
  dma_atc_lk_func  <= lk_busy ? 6'(lk_cur.func) : 6'd0;
  dma_atc_lk_page  <= lk_busy ? lk_cur.page : '0;
endfunction

function automatic void drive_rb();
  if (rb_queue.size() > 0) begin
    rb_pipe[0] = rb_queue.pop_front();
    rb_pipe[0].active = 1;
    rb_pipe_serial[0] = rb_serial_q.pop_front();
    rb_valid <= 1'b1;
    rb_write <= rb_pipe[0].write;
    rb_func  <= 6'(rb_pipe[0].func);
    rb_addr  <= rb_pipe[0].addr;
    rb_wdata <= rb_pipe[0].wdata;
    rb_be    <= rb_pipe[0].be;
  end else begin
    rb_valid <= 1'b0;
    rb_write <= 1'b0;
    rb_wdata <= '0;
    rb_be    <= '0;
  end
endfunction

// The last beat of the completion kept for a sweep waits for the cycle in
// which the sweep starts, so the completion is handed over with its clear.
function automatic bit sweep_last_waits();
  return rx_cur == sweep_cpl && rx_beat == rx_cur.beats.size() - 1;
endfunction

function automatic void drive_rx();
  if (rx_cur == null && rx_queue.size() > 0) begin
    if (rx_queue[0].gap_before > 0) begin
      rx_queue[0].gap_before--;
    end else begin
      rx_cur  = rx_queue.pop_front();
      rx_beat = 0;
    end
  end
  if (!rx_busy && rx_cur != null && !sweep_last_waits())
    rx_busy = rx_cur.inval || chance(rx_beat_pct);
  rxd_atc_valid <= rx_busy;
  rxd_atc_sop   <= rx_busy && rx_beat == 0;
  rxd_atc_eop   <= rx_busy && rx_beat == rx_cur.beats.size() - 1;
  rxd_atc_data  <= rx_busy ? rx_cur.beats[rx_beat] : '0;
  rxd_atc_func  <= rx_busy ? 6'(rx_cur.func) : 6'd0;
endfunction

function automatic void drive_all();
  // retire numbered writes in order
  while (writes.size() > 0 && writes[0].retire_at <= cycle) begin
    void'(writes.pop_front());
    retired_total++;
  end
  dma_atc_oldest <= 8'(retired_total);

  sideband_events();
  ats_en <= ats_want;
  bus_master_en <= bm_want;
  ctl_flr_busy <= flr_want;

  for (int f = 0; f < CM_NFUNC; f++) begin
    if (!ring_enabled[f] && ring_restart_at[f] != 0 && cycle >= ring_restart_at[f] &&
          !flr_want[f]) begin
      ring_enabled[f] = 1;
      ring_restart_at[f] = 0;
      ring_prod[f] = 0;
      ring_need_probe[f] = 1;
      ring_ok[f] = 0;
      ring_wait_pulse[f] = 0;
      ring_prefetch[f] = 0;
    end
    dma_atc_ring_on[f] <= ring_enabled[f] && bm_want[f] && !flr_want[f];
  end

  agent_tick();
  drive_rb();
  drive_lookup(generating);
  drive_rx();
  txa_atc_req_ready <= !hold_req_ready && chance(req_ready_pct);
  drive_txa();
  txa_atc_inv_ready <= !hold_inv_ready && chance(inv_ready_pct);
endfunction

// EDGES
always @(posedge clk) begin
  cycle++;
  for (int i = 3; i > 0; i--) begin
    ats_seen[i] = ats_seen[i-1];
    bm_seen[i]  = bm_seen[i-1];
  end
  ats_seen[0] = ats_en;
  bm_seen[0]  = bus_master_en;
  if (!rst_n) begin
    if (atc_txa_req_valid === 1'b1 || atc_txa_inv_valid === 1'b1 || atc_dma_an_valid === 1'b1 ||
          atc_ctl_err_valid === 1'b1 || atc_dma_stop_valid === 1'b1) begin
      fail("a port offers a transfer in reset");
    end
    rx_busy = 0;
    rxd_atc_valid <= 1'b0;
    dma_atc_lk_valid <= 1'b0;
    rb_valid <= 1'b0;
    dma_atc_oldest <= '0;
    txa_atc_req_ready <= 1'b0;
    txa_atc_req_done <= 1'b0;
    txa_atc_inv_ready <= 1'b0;
    ats_en <= ats_want;
    bus_master_en <= bm_want;
    ctl_flr_busy <= flr_want;
    if (release_pending) begin
      drive_rb();
      drive_lookup(0);
    end
  end else begin
    monitor_rb();
    monitor_lookup();
    monitor_rx();
    monitor_req();
    monitor_inv();
    monitor_events();
    model_timers();
    drive_all();
  end
end
