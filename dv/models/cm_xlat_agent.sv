// Answers the host gives a translation request
typedef enum int {
  XLAT_OK,
  XLAT_WCLEAR,
  XLAT_UR,
  XLAT_CA,
  XLAT_NONE,  // never answered
  XLAT_LATE  // answered after the device's timeout
} xlat_answer_e;

typedef bit [CM_PAGE_W-1:0] xlat_page_t;

class cm_xlat_req;
  int                 func;
  xlat_page_t         page;
  bit           [7:0] tag;
  longint             sent;
  longint             due;
  xlat_answer_e       answer;
  bit                 delivered;
endclass

class cm_xlat_inval;
  int func;
  int itag;
  xlat_page_t base;
  int log2;
  longint created;
  longint handed;  // -1 while still queued at the host
  xlat_page_t doomed[$];  // host pages that die with its completion
endclass

class cm_xlat_force;
  int           func;
  bit           any_page;
  xlat_page_t   page;
  xlat_answer_e answer;
  int           latency;  // -1 for the agent's own pick
endclass

class cm_xlat_err;
  int         func;
  bit [127:0] header;
  bit         required;
  bit         seen;
endclass

class cm_xlat_agent extends cm_host_agent;
  virtual cm_top_if vif;
  cm_ref_model ref_model;
  cm_host_mem host_mem;

  // SETTINGS
  bit [15:0] agent_id = 16'h0010;
  int timeout = CM_ATC_TIMEOUT_DEF;  // ATC_TIMEOUT as the test programmed it
  int latency_min = 20;
  int latency_max = 200;
  int answer_pct[6] = '{100, 0, 0, 0, 0, 0};  // in the order of xlat_answer_e
  int s_pct = 20;
  int u_pct = 0;
  int inval_gap;  // mean cycles between random invalidations, 0 for none
  bit [CM_NFUNC-1:0] inval_mask = '1;  // functions random invalidations may pick
  int remap_pct = 60;
  int pass_pct = 50;  // an invalidate passes completions queued ahead of it
  int grace = 400;  // cycles a write taken before a revocation may take to arrive
  int margin = 300;  // answers keep this distance from the device's timeout
  int inval_bound = 40000;  // cycles an invalidate may wait for its completion
  bit strict_prefetch;  // a next-page request before mid-page fails
  bit hold_answers;  // completions wait until the test releases them

  // STATE
  cm_xlat_req pending[$];  // answers not yet handed to RX
  cm_xlat_req history[$];
  cm_xlat_req slot_last[CM_ATC_SLOTS];
  cm_rx_beats rx_queue[$];
  cm_rx_beats held[$];
  cm_xlat_force forced[$];
  cm_xlat_inval invals[int];  // func * 32 + ITag
  cm_xlat_err err_expected[$];
  xlat_page_t host_block[bit [63:0]];  // (function, IOVA block) to host block
  bit [63:0] owner[xlat_page_t];  // host page to (function, IOVA page)
  longint granted_at[xlat_page_t];
  longint dead_at[xlat_page_t];
  bit untranslated_page[bit [63:0]];
  longint revoked_at[CM_NFUNC];
  longint inval_at[CM_NFUNC];  // newest invalidate of the function
  longint ats_off_since[CM_NFUNC];
  longint ats_on_since[CM_NFUNC];  // an entry staged before the rise may still leave untranslated
  bit ats_before[CM_NFUNC];
  bit flr_before[CM_NFUNC];
  xlat_page_t last_page[CM_NFUNC];
  bit page_known[CM_NFUNC];
  bit prefetched[bit [63:0]];
  int requests_for[bit [63:0]];
  longint requested_at[bit [63:0]];
  int next_block;

  // RESULTS
  longint requests_seen;
  longint requests_of[CM_NFUNC];
  longint answers_of[6];
  longint prefetches;
  longint early_prefetches;
  longint crossings;
  longint crossings_prefetched;
  longint translated_writes;
  longint untranslated_entries;
  longint invals_sent;
  longint inval_cpls;
  longint remaps;
  longint inval_latency_max;
  longint errors_taken;
  longint late_reuses;  // slots reused while a late answer was still to come

  function new(virtual cm_top_if vif, cm_ref_model ref_model, cm_host_mem host_mem);
    this.vif = vif;
    this.ref_model = ref_model;
    this.host_mem = host_mem;
    host_mem.xlat_agent = 1;
    for (int f = 0; f < CM_NFUNC; f++) begin
      revoked_at[f] = -1;
      inval_at[f] = -1;
      ats_off_since[f] = 0;
      ats_on_since[f] = 0;
    end
  endfunction

  function void fail(string message);
    errors++;
    $error("[%0d] xlat: %s", vif.cycle, message);
  endfunction

  function bit [63:0] key(int func, xlat_page_t page);
    return {6'(func), page};
  endfunction

  // HOST MAP
  // Blocks of 16 pages are mapped together, so an S range up to 64 KiB is
  // contiguous on both sides. Host blocks are never reused.
  function xlat_page_t fresh_block();
    xlat_page_t low = 52'h0_0000_0004_0000;
    xlat_page_t high = 52'h0_0000_0500_0000;
    next_block++;
    return ($urandom_range(1) ? high : low) + 52'(next_block) * 16;
  endfunction

  function void map_block(int func, xlat_page_t block);
    xlat_page_t hb = fresh_block();
    host_block[key(func, block)] = hb;
    for (int p = 0; p < 16; p++) owner[hb+p] = key(func, block + p);
  endfunction

  function xlat_page_t host_page(int func, xlat_page_t page);
    xlat_page_t block = page & ~xlat_page_t'(15);
    if (!host_block.exists(key(func, block))) map_block(func, block);
    return host_block[key(func, block)] | (page & 15);
  endfunction

  // The old host pages of a block die once the invalidate for it completes
  function void remap(int func, xlat_page_t page, ref xlat_page_t doomed[$]);
    xlat_page_t block = page & ~xlat_page_t'(15);
    xlat_page_t old = host_page(func, block);
    for (int p = 0; p < 16; p++) doomed.push_back(old + p);
    map_block(func, block);
    remaps++;
  endfunction

  // A remap while ATS is off needs no invalidate, because the device
  // dropped the function's translations at the fall
  function void remap_silent(int func, xlat_page_t page);
    xlat_page_t doomed[$];
    remap(func, page, doomed);
    foreach (doomed[i]) dead_at[doomed[i]] = vif.cycle + grace;
  endfunction

  // Range encoding: with S set, a range of 2^m pages has its low m-1 page
  // bits set and bit m-1 clear
  function xlat_page_t range_field(xlat_page_t base, int log2);
    if (log2 == 0) return base;
    return (base & ~((xlat_page_t'(1) << log2) - 1)) | ((xlat_page_t'(1) << (log2 - 1)) - 1);
  endfunction

  function bit [127:0] entry_beat(xlat_page_t field, bit s, bit u, bit w);
    bit [63:0] addr = {field, 12'd0};
    bit [31:0] low = addr[31:0];
    low[CM_XC_R] = $urandom_range(1);
    low[CM_XC_W] = w;
    low[CM_XC_U] = u;
    low[CM_XC_N] = $urandom_range(3) == 0;
    low[CM_XC_S] = s;
    return {64'd0, low, addr[63:32]};
  endfunction

  function bit [127:0] range_beat(xlat_page_t field, bit s);
    bit [63:0] addr = {field, 12'd0};
    addr[CM_XC_S] = s;
    return {64'd0, addr[31:0], addr[63:32]};
  endfunction

  // RING POSITION, as the host has received it
  function xlat_page_t ring_page(int func, longint entry);
    cm_ring_state r = host_mem.ring[func];
    bit [63:0] addr = r.base + 64 * (entry % r.slots());
    return addr[63:12];
  endfunction

  function int ring_pages(int func);
    cm_ring_state r = host_mem.ring[func];
    return (r.slots() * 64 + 4095) / 4096;
  endfunction

  function bit in_ring(int func, xlat_page_t page);
    cm_ring_state r = host_mem.ring[func];
    xlat_page_t   first = r.base[63:12];
    return page >= first && page < first + ring_pages(func);
  endfunction

  // TEST CONTROLS
  function void force_answer(int func, xlat_answer_e answer, int latency = -1, bit any_page = 1,
                             xlat_page_t page = 0);
    cm_xlat_force x = new();
    x.func = func;
    x.any_page = any_page;
    x.page = page;
    x.answer = answer;
    x.latency = latency;
    forced.push_back(x);
  endfunction

  function void release_held();
    foreach (held[i]) rx_queue.push_back(held[i]);
    held.delete();
  endfunction

  function int outstanding_invals(int func = -1);
    int count = 0;
    foreach (invals[k]) if (func < 0 || invals[k].func == func) count++;
    return count;
  endfunction


  // TRANSLATION REQUESTS
  function bit slot_busy(cm_xlat_req r);
    if (r.delivered) return 0;
    if (r.answer == XLAT_NONE || r.answer == XLAT_LATE)
      return vif.cycle < r.sent + 2 * timeout - 64;
    return 1;
  endfunction

  function xlat_answer_e pick_answer(int func, xlat_page_t page, output int latency);
    int total = 0;
    int roll;
    latency = -1;
    foreach (forced[i]) begin
      if (forced[i].func == func && (forced[i].any_page || forced[i].page == page)) begin
        xlat_answer_e a = forced[i].answer;
        latency = forced[i].latency;
        forced.delete(i);
        return a;
      end
    end
    foreach (answer_pct[a]) total += answer_pct[a];
    roll = $urandom_range(total - 1);
    for (int a = 0; a < 6; a++) begin
      if (roll < answer_pct[a]) return xlat_answer_e'(a);
      roll -= answer_pct[a];
    end
    return XLAT_OK;
  endfunction

  function int pick_latency(xlat_answer_e answer);
    int top = latency_max < timeout - margin ? latency_max : timeout - margin;
    if (answer == XLAT_LATE) return $urandom_range(timeout + 3 * margin, timeout + margin);
    return $urandom_range(top, latency_min < top ? latency_min : top);
  endfunction

  virtual function bit take_request(cm_tx_tlp t);
    cm_xlat_req r = new();
    bit [15:0] rid = t.hdr[1][31:16];
    bit [63:0] iova = {t.hdr[2], t.hdr[3]};
    int f = host_mem.func_of(rid);
    int latency;
    string what = $sformatf("translation request of %h tag %h", iova, t.hdr[1][15:8]);
    requests_seen++;
    if (t.fmt() != CM_FMT_4DW || t.hdr[0][9:0] != 2 || t.hdr[1][7:0] != 8'hFF)
      fail($sformatf("%s: DW0 %h DW1 %h", what, t.hdr[0], t.hdr[1]));
    if (iova[11:0] != 0) fail($sformatf("%s not page aligned", what));
    if (f <= 0) begin
      fail($sformatf("%s with requester ID %h of no VF", what, rid));
      return 1;
    end
    what = $sformatf("VF %0d %s", f, what);
    requests_of[f]++;
    if (!vif.ats_en[f] && vif.cycle > ats_off_since[f] + grace)
      fail($sformatf("%s with ATS off since cycle %0d", what, ats_off_since[f]));
    if (host_mem.master_off_since[f] >= 0 && vif.cycle > host_mem.master_off_since[f] + grace)
      fail($sformatf("%s with bus mastering off", what));
    if (host_mem.ring[f].enable && !in_ring(f, iova[63:12]))
      fail($sformatf("%s outside the ring at %h", what, host_mem.ring[f].base));

    // Slot reuse: a slot waits for its answer, or two timeouts after no answer
    r.tag = t.hdr[1][15:8];
    if (slot_last[r.tag[2:0]] != null && slot_last[r.tag[2:0]].answer == XLAT_LATE &&
        !slot_last[r.tag[2:0]].delivered)
      late_reuses++;
    if (slot_last[r.tag[2:0]] != null && slot_busy(slot_last[r.tag[2:0]]))
      fail($sformatf(
           "%s reuses a slot whose request of cycle %0d is still open",
           what,
           slot_last[r.tag[2:0]].sent
           ));
    if (slot_last[r.tag[2:0]] != null && !slot_last[r.tag[2:0]].delivered &&
        slot_last[r.tag[2:0]].tag == r.tag)
      fail($sformatf("%s has the generation of an unanswered request", what));
    r.func   = f;
    r.page   = iova[63:12];
    r.sent   = vif.cycle;
    r.answer = pick_answer(f, r.page, latency);
    requests_for[key(f, r.page)]++;
    requested_at[key(f, r.page)] = vif.cycle;
    if (latency < 0) latency = pick_latency(r.answer);
    r.due = vif.cycle + latency;
    answers_of[r.answer]++;
    slot_last[r.tag[2:0]] = r;
    if (r.answer != XLAT_NONE) pending.push_back(r);
    history.push_back(r);
    note_prefetch(f, r.page);
    return 1;
  endfunction

  // A request for the page after the producer's is a prefetch, which may
  // only come once the producer is in the second half of its page
  function void note_prefetch(int f, xlat_page_t page);
    cm_ring_state rs = host_mem.ring[f];
    xlat_page_t current;
    xlat_page_t next;
    int offset;
    if (!rs.running || ring_pages(f) < 2) return;
    current = ring_page(f, rs.entries);
    next = current + 1;
    if (next == rs.base[63:12] + ring_pages(f)) next = rs.base[63:12];
    if (page != next) return;
    prefetches++;
    prefetched[key(f, page)] = 1;
    offset = rs.entries % CM_PAGE_ENTRIES;
    if (offset < CM_PAGE_ENTRIES / 2 - 8) begin
      early_prefetches++;
      if (strict_prefetch)
        fail($sformatf(
             "VF %0d request for next page %h with the producer at entry %0d of its page",
             f,
             page,
             offset
             ));
    end
  endfunction

  // ANSWERS
  // The host map is read when the answer is built, so a remap after this
  // point leaves the old page in the completion
  function void deliver(cm_xlat_req r);
    cm_rx_beats t = new();
    bit [31:0] dw0 = '0;
    bit [31:0] dw1 = '0;
    bit [31:0] dw2 = '0;
    bit data = r.answer != XLAT_UR && r.answer != XLAT_CA;
    xlat_page_t hp = host_page(r.func, r.page);
    bit s = $urandom_range(99) < s_pct;
    int log2 = s ? $urandom_range(4, 1) : 0;
    bit u = r.answer == XLAT_OK && $urandom_range(99) < u_pct;

    // A late answer names a host page never granted, so that a device
    // installing it is caught at the first write
    if (r.answer == XLAT_LATE) begin
      xlat_page_t block = r.page & ~xlat_page_t'(15);
      hp = fresh_block();
      for (int p = 0; p < 16; p++) owner[hp+p] = key(r.func, block + p);
      hp = hp | (r.page & 15);
    end

    dw0[CM_H_FMT_HI:CM_H_FMT_LO] = data ? CM_FMT_3DW_D : CM_FMT_3DW;
    dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_CPL;
    dw0[CM_H_LEN_HI:CM_H_LEN_LO] = data ? 10'd2 : 10'd0;
    dw1[CM_H_CID_HI:CM_H_CID_LO] = agent_id;
    dw1[CM_H_CST_HI:CM_H_CST_LO] = r.answer == XLAT_UR ? CM_CPL_UR :
        r.answer == XLAT_CA ? CM_CPL_CA : CM_CPL_SC;
    dw1[CM_H_BC_HI:CM_H_BC_LO] = 12'd8;
    dw2[31:16] = ref_model.rid_of(r.func);
    dw2[15:8] = r.tag;
    t.func = r.func;
    t.label = "translation completion";
    t.beats.push_back({32'd0, dw2, dw1, dw0});
    if (data) t.beats.push_back(entry_beat(range_field(hp, log2), s, u, r.answer != XLAT_WCLEAR));
    r.delivered = 1;
    if (r.answer == XLAT_OK && u) untranslated_page[key(r.func, r.page)] = 1;
    else if (r.answer == XLAT_OK) granted_at[hp] = vif.cycle;

    // A late answer matches no request and must be reported once. After an
    // ATS fall, FLR or invalidate the device may count it as stale instead.
    if (r.answer == XLAT_LATE)
      expect_error(r.func, t.beats[0], revoked_at[r.func] < r.sent && inval_at[r.func] < r.sent);
    else if (vif.flr_req[r.func] || !vif.rst_n) expect_error(r.func, t.beats[0], 0);
    if (hold_answers) held.push_back(t);
    else rx_queue.push_back(t);
  endfunction

  function void expect_error(int func, bit [127:0] header, bit required);
    cm_xlat_err e = new();
    e.func = func;
    e.header = header;
    e.required = required;
    err_expected.push_back(e);
  endfunction

  // A completion whose tag matches nothing the device has open
  function void send_bogus(int func);
    cm_rx_beats t = new();
    bit [31:0] dw0 = '0;
    bit [31:0] dw1 = '0;
    bit [31:0] dw2 = '0;
    int slot = $urandom_range(CM_ATC_SLOTS - 1);
    dw0[CM_H_FMT_HI:CM_H_FMT_LO] = CM_FMT_3DW_D;
    dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_CPL;
    dw0[CM_H_LEN_HI:CM_H_LEN_LO] = 10'd2;
    dw1[CM_H_CID_HI:CM_H_CID_LO] = agent_id;
    dw1[CM_H_BC_HI:CM_H_BC_LO] = 12'd8;
    dw2[31:16] = ref_model.rid_of(func);

    // Half the generations away from the slot's last request, so that no
    // request the device may have open matches
    dw2[15:8] = {5'($urandom_range(31)), 3'(slot)};
    if (slot_last[slot] != null) dw2[15:11] = slot_last[slot].tag[7:3] + 5'd16;
    t.func = func;
    t.beats.push_back({32'd0, dw2, dw1, dw0});
    t.beats.push_back(entry_beat(52'h0_0000_0006_0000, 0, 0, 1));
    expect_error(func, t.beats[0], 1);
    rx_queue.push_back(t);
  endfunction

  // INVALIDATE REQUESTS
  function int free_itag(int func);
    int start = $urandom_range(CM_NITAG - 1);
    for (int n = 0; n < CM_NITAG; n++) begin
      int itag = (start + n) % CM_NITAG;
      if (!invals.exists(func * CM_NITAG + itag)) return itag;
    end
    return -1;
  endfunction

  // With remap set the blocks in the range move to new host pages first, as
  // an IOMMU changes its tables before it invalidates
  function cm_xlat_inval invalidate(int func, xlat_page_t page, int log2, bit do_remap, bit pass);
    cm_xlat_inval inv;
    cm_rx_beats t;
    bit [31:0] dw0 = '0;
    bit [31:0] dw1 = '0;
    bit [31:0] dw2 = '0;
    int itag = free_itag(func);
    int at;
    if (itag < 0) return null;
    inv = new();
    t   = new();
    // A remap moves whole blocks, so the invalidate must cover them
    if (do_remap && log2 < 4) log2 = 4;
    inv.func = func;
    inv.itag = itag;
    inv.log2 = log2;
    inv.base = page & ~((xlat_page_t'(1) << log2) - 1);
    inv.created = vif.cycle;
    inval_at[func] = vif.cycle;
    inv.handed = -1;
    if (do_remap) begin
      xlat_page_t block = inv.base & ~xlat_page_t'(15);
      do begin
        if (host_block.exists(key(func, block))) remap(func, block, inv.doomed);
        block += 16;
      end while (block < inv.base + (xlat_page_t'(1) << log2));
    end
    dw0[CM_H_FMT_HI:CM_H_FMT_LO] = CM_FMT_4DW_D;
    dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_MSG_ID;
    dw0[CM_H_LEN_HI:CM_H_LEN_LO] = 10'd2;
    dw1[CM_H_RID_HI:CM_H_RID_LO] = agent_id;
    dw1[CM_INV_ITAG_LO+:CM_INV_ITAG_W] = CM_INV_ITAG_W'(itag);
    dw1[CM_H_MSG_HI:CM_H_MSG_LO] = CM_MSG_INV_REQ;
    dw2[31:16] = ref_model.rid_of(func);
    t.func = func;
    t.label = $sformatf("invalidate %0d", itag);
    t.beats.push_back({32'd0, dw2, dw1, dw0});
    t.beats.push_back(range_beat(range_field(inv.base, log2), log2 != 0));
    invals[func*CM_NITAG+itag] = inv;
    invals_sent++;

    // A posted request may pass completions still queued at the host, but
    // not another invalidate
    at = rx_queue.size();
    if (pass) begin
      for (int i = rx_queue.size() - 1; i >= 0; i--) begin
        if (rx_queue[i].label != "translation completion") break;
        at = i;
      end
    end
    rx_queue.insert(at, t);
    return inv;
  endfunction

  function void random_inval();
    int list[$];
    int f;
    longint entry;
    xlat_page_t page;
    for (int g = 1; g < CM_NFUNC; g++)
    if (inval_mask[g] && vif.ats_en[g] && host_mem.ring[g].running && !vif.flr_req[g])
      list.push_back(g);
    if (list.size() == 0) return;
    f = list[$urandom_range(list.size()-1)];
    entry = host_mem.ring[f].entries + $urandom_range(CM_PAGE_ENTRIES);
    page = ring_page(f, entry);
    if ($urandom_range(99) < remap_pct)
      void'(invalidate(f, page, 4, 1, $urandom_range(99) < pass_pct));
    else void'(invalidate(f, page, $urandom_range(3) == 0 ? $urandom_range(5, 1) : 0, 0, 0));
  endfunction

  // RX
  virtual function bit next_rx(output cm_req r);
    cm_rx_beats t;
    r = null;
    if (rx_queue.size() == 0) return 0;
    t = rx_queue.pop_front();
    if (t.label.substr(0, 9) == "invalidate") begin
      int itag = t.beats[0][32+CM_INV_ITAG_LO+:CM_INV_ITAG_W];
      if (invals.exists(t.func * CM_NITAG + itag)) invals[t.func*CM_NITAG+itag].handed = vif.cycle;
    end
    r = t;
    return 1;
  endfunction

  // PER CYCLE
  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      tick();
    end
  endtask

  function void tick();
    for (int f = 1; f < CM_NFUNC; f++) begin
      if (ats_before[f] && !vif.ats_en[f]) begin
        ats_off_since[f] = vif.cycle;
        revoked_at[f] = vif.cycle;
      end
      if (!ats_before[f] && vif.ats_en[f]) ats_on_since[f] = vif.cycle;
      if (vif.flr_req[f] && !flr_before[f]) revoked_at[f] = vif.cycle;
      if (vif.flr_req[0] && !flr_before[0]) revoked_at[f] = vif.cycle;
      ats_before[f] = vif.ats_en[f];
    end
    for (int f = 0; f < CM_NFUNC; f++) flr_before[f] = vif.flr_req[f];
    for (int i = 0; i < pending.size();) begin
      if (pending[i].due <= vif.cycle) begin
        deliver(pending[i]);
        pending.delete(i);
      end else i++;
    end
    foreach (invals[k]) begin
      if (invals[k].handed >= 0 && vif.cycle == invals[k].handed + inval_bound)
        fail($sformatf(
             "VF %0d ITag %0d: no invalidate completion %0d cycles after the request",
             invals[k].func,
             invals[k].itag,
             inval_bound
             ));
    end
    if (inval_gap > 0 && $urandom_range(inval_gap - 1) == 0) random_inval();
  endfunction

  // HOST CHECKS
  virtual function void on_posted(cm_tx_tlp t);
    if (t.typ() == CM_TYPE_MEM && t.has_data()) ring_write(t);
    else if (t.typ() [4:3] == 2'b10) inval_completion(t);
  endfunction

  function void inval_completion(cm_tx_tlp t);
    bit [15:0] rid = t.hdr[1][31:16];
    int f = host_mem.func_of(rid);
    bit [31:0] vector = t.hdr[3];
    int itag = -1;
    cm_xlat_inval inv;
    string what = $sformatf("invalidate completion from %h, ITag vector %h", rid, vector);
    if (t.fmt() != CM_FMT_4DW || t.typ() != CM_TYPE_MSG_ID || t.hdr[1][7:0] != CM_MSG_INV_CPL) begin
      fail($sformatf("message DW0 %h DW1 %h is no invalidate completion", t.hdr[0], t.hdr[1]));
      return;
    end
    if (t.hdr[0][9:0] != 0) fail($sformatf("%s: Length %0d", what, t.hdr[0][9:0]));
    if (t.hdr[2][31:16] != agent_id)
      fail($sformatf("%s sent to %h, not the translation agent %h", what, t.hdr[2][31:16], agent_id
           ));
    if (t.hdr[2][2:0] != 1) fail($sformatf("%s: completion count %0d", what, t.hdr[2][2:0]));
    if ($countones(vector) != 1) begin
      fail($sformatf("%s: not exactly one ITag", what));
      return;
    end
    for (int b = 0; b < CM_NITAG; b++) if (vector[b]) itag = b;
    if (f < 0 || !invals.exists(f * CM_NITAG + itag)) begin
      fail($sformatf("%s: function %0d has no invalidate open with that ITag", what, f));
      return;
    end
    inv = invals[f*CM_NITAG+itag];
    if (inv.handed < 0) fail($sformatf("%s before its request was sent", what));
    else if (vif.cycle - inv.handed > inval_latency_max) inval_latency_max = vif.cycle - inv.handed;
    foreach (inv.doomed[i]) dead_at[inv.doomed[i]] = vif.cycle;
    invals.delete(f * CM_NITAG + itag);
    inval_cpls++;
  endfunction

  function void ring_write(cm_tx_tlp t);
    bit [15:0] rid = t.hdr[1][31:16];
    int f = host_mem.func_of(rid);
    bit [63:0] addr = t.four_dw() ? {t.hdr[2], t.hdr[3][31:2], 2'b00} : {32'd0, t.hdr[2][31:2], 2'b00};
    xlat_page_t hp = addr[63:12];
    cm_ring_state rs;
    bit [63:0] expected;
    string what;
    if (f <= 0) return;
    rs = host_mem.ring[f];
    expected = rs.base + 64 * (rs.entries % rs.slots());
    what = $sformatf("VF %0d entry %0d at %h", f, rs.entries, addr);
    if (t.at() != CM_AT_TRANSLATED) begin
      if (addr >= rs.base && addr < rs.base + 64 * rs.slots() && t.len() == 16) begin
        untranslated_entries++;
        if (vif.ats_en[f] && ats_off_since[f] + grace < vif.cycle && ats_on_since[f] + grace < vif.cycle
            && revoked_at[f] + grace < vif.cycle
            && !untranslated_page[key(
                f, addr[63:12]
            )] && rs.running)
          fail($sformatf("%s untranslated with ATS on", what));
        note_crossing(f, addr[63:12]);
      end
      return;
    end
    translated_writes++;
    if (!vif.ats_en[f] && vif.cycle > ats_off_since[f] + grace)
      fail($sformatf("%s translated with ATS off since cycle %0d", what, ats_off_since[f]));
    if (!owner.exists(hp) || owner[hp][57:52] != f) begin
      fail($sformatf("%s: host page never given to the function", what));
      return;
    end
    if (!granted_at.exists(hp)) fail($sformatf("%s: host page never granted", what));
    else if (dead_at.exists(hp) && vif.cycle > dead_at[hp])
      fail($sformatf("%s: host page revoked at cycle %0d", what, dead_at[hp]));
    else if (granted_at[hp] < revoked_at[f] && vif.cycle > revoked_at[f] + grace)
      fail($sformatf(
           "%s: translation granted at %0d, before the ATS fall or FLR at %0d",
           what,
           granted_at[hp],
           revoked_at[f]
           ));
    if (rs.enable && {owner[hp][51:0], addr[11:0]} != expected)
      fail($sformatf(
           "%s is IOVA %h, the ring's next entry is at %h",
           what,
           {
             owner[hp][51:0], addr[11:0]
           },
           expected
           ));
    note_crossing(f, owner[hp][51:0]);
  endfunction

  function void note_crossing(int f, xlat_page_t page);
    if (page_known[f] && page != last_page[f]) begin
      crossings++;
      if (prefetched.exists(key(f, page))) crossings_prefetched++;
    end
    prefetched.delete(key(f, page));
    page_known[f] = 1;
    last_page[f]  = page;
  endfunction

  // ERROR PORT
  virtual function bit take_error(int func, int err_type, bit hdr_valid, bit [127:0] hdr);
    if (err_type != CM_ERR_UNEXP_CPL) return 0;
    foreach (err_expected[i]) begin
      cm_xlat_err e = err_expected[i];
      if (e.seen || e.func != func || (hdr_valid && hdr != e.header)) continue;
      e.seen = 1;
      errors_taken++;
      return 1;
    end
    return 0;
  endfunction

  virtual function void on_reset();
    pending.delete();
    history.delete();
    rx_queue.delete();
    held.delete();
    invals.delete();
    err_expected.delete();
    foreach (slot_last[s]) slot_last[s] = null;
    for (int f = 0; f < CM_NFUNC; f++) begin
      revoked_at[f] = vif.cycle;
      page_known[f] = 0;
    end
  endfunction

  virtual function void final_checks();
    foreach (invals[k])
    fail($sformatf(
         "VF %0d ITag %0d: no invalidate completion (request handed at %0d)",
         invals[k].func,
         invals[k].itag,
         invals[k].handed
         ));
    foreach (err_expected[i])
    if (err_expected[i].required && !err_expected[i].seen)
      fail($sformatf(
           "function %0d: no unexpected-completion record for %h",
           err_expected[i].func,
           err_expected[i].header[95:0]
           ));
  endfunction

  virtual function void summary();
    $display(
        "xlat: %0d requests (%0d ok, %0d W clear, %0d UR, %0d CA, %0d unanswered, %0d late), %0d prefetches (%0d early)",
        requests_seen, answers_of[XLAT_OK], answers_of[XLAT_WCLEAR], answers_of[XLAT_UR],
        answers_of[XLAT_CA], answers_of[XLAT_NONE], answers_of[XLAT_LATE], prefetches,
        early_prefetches);
    $display(
        "xlat: %0d translated writes, %0d untranslated entries, %0d page crossings (%0d prefetched), %0d remaps",
        translated_writes, untranslated_entries, crossings, crossings_prefetched, remaps);
    $display(
        "xlat: %0d invalidates, %0d completions (latency max %0d), %0d unexpected-completion records, %0d mismatches",
        invals_sent, inval_cpls, inval_latency_max, errors_taken, errors);
  endfunction
endclass
