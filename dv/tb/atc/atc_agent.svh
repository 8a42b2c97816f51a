// HOST TRANSLATION AGENT
function automatic int random_answer(atc_req r);
  int total = 0;
  int roll;
  int f = r.func;
  if (!generating) return ANS_OK;
  if (r.retry && random_events) return chance(50) ? ANS_OK : pick(ANS_WCLEAR, ANS_NONE);

  // one faulting answer per function at a time keeps the fault count exact
  if (fault_state[f] != FC_NONE || agent_faulting[f] != 0) return ANS_OK;
  for (int a = 0; a < 6; a++) total += answer_pct[a];
  roll = pick(0, total - 1);
  for (int a = 0; a < 6; a++) begin
    if (roll < answer_pct[a]) return a;
    roll -= answer_pct[a];
  end
  return ANS_OK;
endfunction

function automatic int random_latency(int answer);
  if (answer == ANS_LATE) return timeout_cycles + pick(200, timeout_cycles + 600);
  if (!generating) return pick(8, 40);
  if (chance(long_pct)) return pick(lat_max, timeout_cycles - 300);
  return pick(lat_min, lat_max);
endfunction

function automatic void agent_request(atc_req r);
  key_t k = make_key(r.func, r.page);
  atc_tlp t = new();
  int latency;
  t.req  = r;
  t.func = r.func;
  t.tag  = {5'(r.gen), 3'(r.slot)};
  if (forced_answer.exists(k) && forced_answer[k].size() > 0) begin
    t.answer = forced_answer[k].pop_front();
    latency  = forced_latency[k].pop_front();
  end else begin
    t.answer = random_answer(r);
    latency  = random_latency(t.answer);
  end
  r.answer = t.answer;
  if (t.answer == ANS_NONE) return;
  if (t.answer != ANS_OK && t.answer != ANS_LATE) agent_faulting[r.func]++;
  answers.push_back(t);
  answer_at.push_back(cycle + latency);
endfunction

// The answer is read from the host map when it is built, so a remap after
// this point leaves the old page in the completion.
function automatic void build_completion(atc_tlp t);
  int f = t.func;
  page_t page = t.req.page;
  page_t hp = host.host_page(f, page);
  bit s = chance(s_pct);
  bit u = chance(u_pct);
  int m = s ? pick(1, 4) : 0;
  page_t field = range_field(hp, m);
  t.version = host.block_version(f, page);
  t.addr = u ? page : hp;
  t.untr = u;
  t.beats.delete();
  t.beats.push_back(cpl_header(agent_id[f], rid_table[f], t.tag, t.answer));
  case (t.answer)
    ANS_OK, ANS_LATE: t.beats.push_back(xlat_data(field, s, u, 1'b1, chance(80), chance(20)));
    ANS_WCLEAR: t.beats.push_back(xlat_data(field, s, u, 1'b0, chance(50), chance(20)));
    default: ;
  endcase
  if (t.answer != ANS_OK && t.answer != ANS_LATE && agent_faulting[f] > 0) begin
    agent_faulting[f]--;
  end
endfunction

// A completion whose tag, generation or function matches nothing outstanding.
function automatic void send_bogus_completion();
  atc_tlp t = new();
  int f = pick(1, CM_NFUNC - 1);
  int slot = pick(0, CM_ATC_SLOTS - 1);
  atc_req r = slot_req[slot];
  int gen = slot_gen[slot];
  t.func   = f;
  t.answer = ANS_OK;
  if (r != null && r.state <= REQ_STALE && chance(50)) begin
    t.func = (r.func % (CM_NFUNC - 1)) + 1;
    gen = r.gen;
  end else begin
    gen = (slot_gen[slot] + pick(7, 23)) % 32;
  end
  t.tag = {5'(gen), 3'(slot)};
  t.beats.push_back(cpl_header(agent_id[t.func], rid_table[t.func], t.tag, ANS_OK));
  t.beats.push_back(xlat_data({$urandom, $urandom}, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0));
  rx_queue.push_back(t);
endfunction

// INVALIDATE REQUESTS
function automatic int free_itag(int f);
  int start = pick(0, CM_NITAG - 1);
  for (int n = 0; n < CM_NITAG; n++) begin
    int t = (start + n) % CM_NITAG;
    if (!itag_busy[f][t]) return t;
  end
  return -1;
endfunction

function automatic atc_inval send_inval(int f, page_t base, int log2, bit remap, bit pass, int gap);
  atc_inval inv = new();
  atc_tlp t = new();
  int itag = free_itag(f);
  int at;
  if (itag < 0) return null;
  itag_busy[f][itag] = 1;
  inv.func = f;
  inv.itag = itag;
  inv.agent_id = agent_id[f];
  inv.base = range_base(range_field(base, log2), log2 != 0);
  inv.log2 = log2;
  inv.remap = remap;
  inv.version = host.block_version(f, base);
  t.inval = 1;
  t.inv = inv;
  t.func = f;
  t.gap_before = gap;
  t.beats.push_back(inval_header(agent_id[f], rid_table[f], itag));
  t.beats.push_back(xlat_data(range_field(base, log2), log2 != 0, 1'b0, 1'b0, 1'b0, 1'b0));
  invals.push_back(inv);

  // posted requests may pass completions still queued at the host
  at = rx_queue.size();
  if (pass) begin
    foreach (rx_queue[i]) begin
      if (!rx_queue[i].inval && at == rx_queue.size()) at = i;
    end
  end
  rx_queue.insert(at, t);
  return inv;
endfunction

// The host moves a whole block and invalidates the pages the device may hold.
function automatic void remap_block(int f, page_t page, bit pass);
  page_t block = block_of(page);
  key_t k = make_key(f, block);
  page_t used[$];
  if (host.inval_busy.exists(k) && host.inval_busy[k]) return;
  host.remap(f, page);
  host.inval_busy[k] = 1;
  for (int p = 0; p < BLOCK_PAGES; p++) begin
    if (looked_up.exists(make_key(f, block + page_t'(p)))) used.push_back(block + page_t'(p));
  end
  if (used.size() > 0 && used.size() <= 2 && chance(70)) begin
    foreach (used[i]) void'(send_inval(f, used[i], 0, 1, pass, 0));
  end else begin
    void'(send_inval(f, block, 4, 1, pass, 0));
  end
endfunction

// A remap while ATS is off needs no invalidation, because the cache dropped
// the function at the fall.
function automatic void remap_silent(int f, page_t page);
  host.remap(f, page);
  foreach (xlats[i]) begin
    if (xlats[i].func == f && block_of(xlats[i].page) == block_of(page) && !xlats[i].dead) begin
      xlats[i].dead = 1;
      xlats[i].dead_at = cycle;
    end
  end
endfunction

function automatic int random_ring_func();
  int list[$];
  for (int f = 1; f < CM_NFUNC; f++) if (ring_enabled[f] || ring_auto[f]) list.push_back(f);
  if (list.size() == 0) return -1;
  return list[pick(0, list.size()-1)];
endfunction

function automatic void random_event();
  int f = random_ring_func();
  int roll = pick(0, 99);
  if (f < 0) return;
  if (roll < 35) begin
    remap_block(f, ring_page(f, ring_prod[f] + pick(0, 2 * CM_PAGE_ENTRIES)), chance(pass_pct));
  end else if (roll < 50) begin
    int g = chance(20) ? 0 : f;
    void'(send_inval(
        g,
        ring_page(
            f, pick(0, 4 * CM_PAGE_ENTRIES)
        ) ^ page_t'(pick(
            0, 1
        )),
        chance(
            30
        ) ? pick(
            1, 5
        ) : 0,
        0,
        0,
        0
    ));
  end else if (roll < 62) begin
    send_bogus_completion();
  end else if (roll < 72) begin
    if (ats_want[f]) begin
      ats_want[f] = 0;
    end else begin
      remap_silent(f, ring_base[f]);
      ats_want[f] = 1;
    end
  end else if (roll < 80) begin
    bm_want[f] = !bm_want[f];
  end else if (roll < 86) begin
    if (!flr_want[f]) flr_want[f] = 1;
  end else if (roll < 92) begin
    if (flr_want[f]) flr_want[f] = 0;
  end else begin
    lookup_t op;
    op.kind = pick(0, 2);
    op.func = f;
    op.page = ring_base[f] + page_t'(pick(0, 40));
    op.from_ring = 0;
    if (ats_en[f] && ats_want[f]) lk_raw.push_back(op);
  end
endfunction

function automatic void agent_tick();
  int i = 0;
  while (i < answers.size()) begin
    if (answer_at[i] <= cycle) begin
      build_completion(answers[i]);
      if (answer_hold) held.push_back(answers[i]);
      else rx_queue.push_back(answers[i]);
      answers.delete(i);
      answer_at.delete(i);
    end else begin
      i++;
    end
  end
  if (generating && random_events && event_gap > 0 && pick(1, event_gap) == 1) random_event();
endfunction
