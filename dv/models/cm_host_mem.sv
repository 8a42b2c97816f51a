// Kinds of posted write the host memory recognises
typedef enum int {
  HOST_ENTRY,
  HOST_WRITE_BACK,
  HOST_MESSAGE,
  HOST_STRAY
} host_kind_e;

class cm_host_write;
  host_kind_e        kind;
  longint            cycle;
  int                func;
  bit         [63:0] addr;
  bit         [ 1:0] at;
  int                index;  // ring entry number, or vector of a message
  bit         [31:0] payload                                             [$];
endclass

// One VF ring as the device should see it, and what the host received
class cm_ring_state;
  // REGISTERS, updated when the write is accepted on RX
  bit     [63:0] base;
  bit     [ 3:0] size;
  bit            enable;
  bit     [13:0] cons;
  bit     [63:0] wb_addr;
  bit     [63:0] wb_next;  // takes effect at the next write-back
  bit     [14:0] thresh;
  bit            status_known;  // cleared where the specification leaves RING_STATUS open

  // RUN STATE
  bit            running;
  bit     [ 2:0] cause;
  int            k;
  bit            status_wb_seen;  // nothing may arrive after the shutdown write-back
  bit            stop_read;  // a RING_STATUS read showed the shutdown
  longint        stop_cycle;  // disable, shutdown or FLR
  longint        entries;  // received since the last enable
  longint        reported;  // entries the last write-back reported
  longint        consumed;  // latest doorbell as a count since enable
  int            thresh_count;
  int            largest_report;  // most entries one write-back reported
  bit     [63:0] run_base;  // base and size the ring was last enabled with
  int            run_k;
  bit            held_open;  // the last ring's entry held on TX may still arrive
  bit     [63:0] held_addr;

  // COUNTERS SINCE RESET OR FLR
  longint        stat_entries;
  longint        stat_wbs;
  longint        stat_requests;
  longint        stat_shutdowns;
  longint        shutdowns_decided;
  longint        ded_discards;
  bit            discards_open;  // a drop the model cannot count may have happened
  bit            ats_seen;  // ATS was on, so RING_FAULT may hold a fault

  function new();
    clear();
  endfunction

  function void clear();
    base = 0;
    size = 6;
    enable = 0;
    cons = 0;
    wb_addr = 0;
    wb_next = 0;
    thresh = 0;
    status_known = 1;
    running = 0;
    cause = 0;
    k = 6;
    status_wb_seen = 0;
    stop_read = 0;
    stop_cycle = -1;
    entries = 0;
    reported = 0;
    consumed = 0;
    thresh_count = 0;
    largest_report = 0;
    run_base = 0;
    run_k = 6;
    held_open = 0;
    held_addr = 0;
    stat_entries = 0;
    stat_wbs = 0;
    stat_requests = 0;
    stat_shutdowns = 0;
    shutdowns_decided = 0;
    ded_discards = 0;
    discards_open = 0;
    ats_seen = 0;
  endfunction

  function int slots();
    return 1 << k;
  endfunction

  function bit [31:0] status();
    return running ? 32'h1 : {28'd0, cause, 1'b0};
  endfunction
endclass

// MSI-X table, events and messages of one function
class cm_msix_state;
  bit     [63:0] addr         [2];
  bit     [31:0] data         [2];
  bit            mask         [2];
  bit     [63:0] addr_old     [2];  // the table before its last write, for a message built earlier
  bit     [31:0] data_old     [2];
  longint        events       [2];
  longint        messages     [2];
  bit            pending      [2];  // an event arrived after the last message
  longint        blocked_since[2];  // -1 while the vector may send
  bit            events_open  [2];  // events the model cannot see (PF sources)

  function new();
    clear();
  endfunction

  function void clear();
    for (int v = 0; v < 2; v++) begin
      addr[v] = 0;
      data[v] = 0;
      mask[v] = 1;
      addr_old[v] = 0;
      data_old[v] = 0;
      events[v] = 0;
      messages[v] = 0;
      pending[v] = 0;
      blocked_since[v] = 0;
      events_open[v] = 0;
    end
  endfunction

  function longint total();
    return messages[0] + messages[1];
  endfunction
endclass

class cm_host_mem;
  virtual cm_top_if vif;
  cm_ref_model ref_model;
  int entropy_fd;

  // SETTINGS
  int grace = 400;  // cycles a write taken before a stop may still take to arrive
  int block_grace = 200;
  bit [11:0] message_page = 12'hFEE;  // address bits 31:20 of message space
  bit xlat_agent;  // a translation agent judges translated writes and messages

  // STATE
  cm_ring_state ring[CM_NFUNC];
  cm_msix_state msix[CM_NFUNC];
  bit in_flr[CM_NFUNC];
  bit ats_before[CM_NFUNC];
  bit ats_ever[CM_NFUNC];  // invalidate completions may follow, even after FLR
  longint master_off_since[CM_NFUNC];  // -1 while bus mastering is on
  cm_host_write log[$];
  int epoch;

  // RESULTS
  int errors;
  longint entries_seen;
  longint write_backs_seen;
  longint messages_seen;
  longint ring_bytes;
  longint ordered_reads;
  longint stat_reads;
  longint full_stops;
  longint lagging_wbs;  // write-backs behind an entry that arrived first

  function new(virtual cm_top_if vif, cm_ref_model ref_model, int entropy_fd);
    this.vif = vif;
    this.ref_model = ref_model;
    this.entropy_fd = entropy_fd;
    for (int f = 0; f < CM_NFUNC; f++) begin
      ring[f] = new();
      msix[f] = new();
      master_off_since[f] = -1;
    end
    open_pf_events();
  endfunction

  function void fail(string message);
    errors++;
    $error("[%0d] host: %s", vif.cycle, message);
  endfunction

  function void reset();
    for (int f = 0; f < CM_NFUNC; f++) begin
      ring[f].clear();
      msix[f].clear();
      in_flr[f] = 0;
      master_off_since[f] = -1;
      ats_ever[f] = 0;
    end
    open_pf_events();
    epoch++;
  endfunction

  // The PF's events come from the sources and the error queue, which the
  // model does not follow, so its messages are counted but not matched
  function void open_pf_events();
    msix[0].events_open = '{1, 1};
  endfunction

  function int func_of(bit [15:0] rid);
    for (int f = 0; f < CM_NFUNC; f++)
    if (ref_model.exists(f) && ref_model.rid_of(f) == rid) return f;
    return -1;
  endfunction

  function bit in_message_space(bit [63:0] addr);
    return addr[31:20] == message_page;
  endfunction

  // SIDEBAND
  function bit vector_blocked(int f, int v);
    return !vif.msix_en[f] || vif.msix_fmask[f] || !vif.bus_master_en[f] || msix[f].mask[v];
  endfunction

  // Called every cycle by the controller model
  function void watch_sideband();
    for (int f = 0; f < CM_NFUNC; f++) begin
      for (int v = 0; v < 2; v++) begin
        if (!vector_blocked(f, v)) msix[f].blocked_since[v] = -1;
        else if (msix[f].blocked_since[v] < 0) msix[f].blocked_since[v] = vif.cycle;
      end
      // Only a fall can drop a staged entry
      if (vif.bus_master_en[f]) master_off_since[f] = -1;
      else if (master_off_since[f] < 0) begin
        master_off_since[f] = vif.cycle;
        if (ring[f].running) ring[f].discards_open = 1;
      end
      if (f > 0 && !vif.bus_master_en[f] && ring[f].enable) ring[f].status_known = 0;

      // Numbered writes are dropped when ATS enable falls
      if (ats_before[f] && !vif.ats_en[f] && ring[f].running) ring[f].discards_open = 1;
      ats_before[f] = vif.ats_en[f];
      if (vif.ats_en[f]) ring[f].ats_seen = 1;
      if (vif.ats_en[f]) ats_ever[f] = 1;
    end
  endfunction

  // FLR, as told by the test
  function void flr_begin(int f);
    in_flr[f] = 1;
    ring[f].stop_cycle = vif.cycle;
    if (f == 0) for (int g = 1; g < CM_NFUNC; g++) flr_begin(g);
  endfunction

  function void flr_end(int f);
    in_flr[f] = 0;
    ring[f].clear();
    msix[f].clear();
    if (f == 0) open_pf_events();
    if (f == 0) for (int g = 1; g < CM_NFUNC; g++) flr_end(g);
  endfunction

  // REGISTER WRITES, in RX order
  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] be);
    for (int b = 0; b < 4; b++) if (be[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function void reg_write(int f, bit [15:0] off, bit [31:0] data, bit [3:0] be);
    if (off >= CM_REGION_MSIX && off < CM_REGION_MSIX + 16'h20) table_write(f, off, data, be);
    else if (f != 0 && off >= CM_RING_BASE_LO && off <= CM_RING_SHUTDOWNS)
      ring_write(f, off, data, be);
  endfunction

  function void table_write(int f, bit [15:0] off, bit [31:0] data, bit [3:0] be);
    cm_msix_state m = msix[f];
    int v = (off - CM_REGION_MSIX) / CM_MSIX_ENTRY_BYTES;
    if (off[3:0] == CM_MSIX_DATA[3:0]) m.data_old[v] = m.data[v];
    else if (off[3:0] != CM_MSIX_CTRL[3:0]) m.addr_old[v] = m.addr[v];
    case (off[3:0])
      CM_MSIX_ADDR_LO[3:0]: m.addr[v][31:0] = merge(m.addr[v][31:0], data, be) & 32'hFFFF_FFFC;
      CM_MSIX_ADDR_HI[3:0]: m.addr[v][63:32] = merge(m.addr[v][63:32], data, be);
      CM_MSIX_DATA[3:0]: m.data[v] = merge(m.data[v], data, be);
      default: m.mask[v] = merge({31'd0, m.mask[v]}, data, be) & 1;
    endcase
  endfunction

  function void ring_write(int f, bit [15:0] off, bit [31:0] data, bit [3:0] be);
    cm_ring_state r = ring[f];
    case (off)
      CM_RING_BASE_LO: if (!r.enable) r.base[31:0] = merge(r.base[31:0], data, be) & 32'hFFFF_FFC0;
      CM_RING_BASE_HI: if (!r.enable) r.base[63:32] = merge(r.base[63:32], data, be);
      CM_RING_SIZE: if (!r.enable) r.size = merge({28'd0, r.size}, data, be) & 32'hF;
      CM_RING_WB_LO: begin
        r.wb_next[31:0] = merge(r.wb_next[31:0], data, be) & 32'hFFFF_FFF8;
        if (!r.enable) r.wb_addr = r.wb_next;
      end
      CM_RING_WB_HI: begin
        r.wb_next[63:32] = merge(r.wb_next[63:32], data, be);
        if (!r.enable) r.wb_addr = r.wb_next;
      end
      CM_RING_THRESH: r.thresh = merge({17'd0, r.thresh}, data, be) & 32'h7FFF;
      CM_RING_CONS: doorbell(f, merge({18'd0, r.cons}, data, be) & 32'h3FFF);
      CM_RING_CTRL: begin
        bit next = merge({31'd0, r.enable}, data, be) & 1;
        if (next && !r.enable) enable_ring(f);
        else if (!next && r.enable) disable_ring(f);
      end
      default: ;
    endcase
  endfunction

  // An entry the TX arbiter took before the disable is still written, to the
  // next slot of the ring as it was, and ahead of every write of the new ring
  function void enable_ring(int f);
    cm_ring_state r = ring[f];
    r.held_addr = r.run_base + 64 * (r.entries % (64'd1 << r.run_k));
    r.held_open = r.stop_cycle >= 0 && r.entries > 0 && r.held_addr != r.base;
    r.run_base = r.base;
    r.run_k = r.size;
    r.enable = 1;
    r.cons = 0;
    r.entries = 0;
    r.reported = 0;
    r.consumed = 0;
    r.thresh_count = 0;
    r.status_wb_seen = 0;
    r.stop_read = 0;
    r.status_known = 1;
    r.stop_cycle = -1;
    r.cause = CM_CAUSE_NONE;
    r.k = r.size;
    ref_model.ring_fed[f] = 1;
    if (r.size < CM_RING_K_MIN || r.size > CM_RING_K_MAX) shut_down(f, CM_CAUSE_SIZE);
    else if (r.base % (64'd64 << r.size) != 0) shut_down(f, CM_CAUSE_BASE);
    else r.running = 1;
  endfunction

  function void disable_ring(int f);
    cm_ring_state r = ring[f];
    r.enable = 0;
    if (r.running) r.discards_open = 1;
    r.running = 0;
    r.stop_cycle = vif.cycle;

    // The cause after a disable is not fixed by the specification
    r.status_known = 0;
  endfunction

  function void shut_down(int f, bit [2:0] cause);
    cm_ring_state r = ring[f];
    if (r.running) r.discards_open = 1;
    r.running = 0;
    r.cause = cause;
    r.stop_cycle = vif.cycle;
    r.shutdowns_decided++;
  endfunction

  // A doorbell is checked against the producer the device holds, which is
  // ahead of the host by the writes in flight. Indexes near that edge are
  // left unjudged, and the tests stay clear of them.
  function void doorbell(int f, bit [13:0] index);
    cm_ring_state r = ring[f];
    longint occupied;
    longint moved;
    r.cons = index;
    if (!r.running) return;
    occupied = r.entries - r.consumed;
    if (index >= r.slots()) begin
      shut_down(f, CM_CAUSE_DOORBELL);
      return;
    end
    moved = (index - r.consumed) % r.slots();
    if (moved < 0) moved += r.slots();
    if (moved <= occupied) r.consumed += moved;
    else if (moved > occupied + 32) shut_down(f, CM_CAUSE_DOORBELL);
    else fail($sformatf("VF %0d doorbell %0d too near the producer to judge", f, index));
  endfunction

  // A double error in a staged entry, injected by the test
  function void ded_discard(int f);
    ring[f].ded_discards++;
  endfunction

  // POSTED TLPS, in arrival order
  function void receive(cm_tx_tlp t);
    cm_host_write w = new();
    bit [15:0] rid = t.hdr[1][31:16];
    w.cycle = vif.cycle;
    w.addr = t.four_dw() ? {t.hdr[2], t.hdr[3][31:2], 2'b00} : {32'd0, t.hdr[2][31:2], 2'b00};
    w.at = t.at();
    w.payload = t.payload;
    w.func = func_of(rid);
    w.kind = HOST_STRAY;
    log.push_back(w);

    // Messages are invalidate completions, the translation agent's to check
    if (t.typ() != CM_TYPE_MEM) begin
      if (!xlat_agent && (w.func < 0 || !ats_ever[w.func]))
        fail($sformatf(
             "message TLP, DW0 %h, from function %0d that never had ATS on", t.hdr[0], w.func));
      return;
    end
    if (w.func < 0) begin
      fail($sformatf("posted write to %h with requester ID %h of no function", w.addr, rid));
      return;
    end
    if (t.four_dw() != (w.addr[63:32] != 0))
      fail($sformatf(
           "function %0d write to %h with a %0d-DW header", w.func, w.addr, t.four_dw() ? 4 : 3));
    if (t.hdr[0][17:12] != 0 || t.hdr[0][23] || t.hdr[0][19])
      fail($sformatf(
           "function %0d write to %h: DW0 %h sets TD, EP, attributes or tag bits",
           w.func,
           w.addr,
           t.hdr[0]
           ));
    if (in_message_space(w.addr)) message(w, t);
    else if (w.func > 0 && held_entry(w, t)) return;
    else if (w.func > 0 && is_write_back(w)) write_back(w, t);
    else if (w.func > 0 && in_ring(w)) entry(w, t);
    else
      fail($sformatf(
           "function %0d write of %0d DW to %h outside every ring and message",
           w.func,
           t.len(),
           w.addr
           ));
  endfunction

  function bit is_write_back(cm_host_write w);
    cm_ring_state r = ring[w.func];
    return w.addr == r.wb_addr || w.addr == r.wb_next;
  endfunction

  // Translated addresses are the translation agent's to check
  function bit in_ring(cm_host_write w);
    cm_ring_state r = ring[w.func];
    if (w.at == CM_AT_TRANSLATED && (r.enable || r.stop_cycle >= 0)) return 1;
    return w.addr >= r.base && w.addr < r.base + (64'd64 << r.k);
  endfunction

  // The held entry counts for the ring that was disabled
  function bit held_entry(cm_host_write w, cm_tx_tlp t);
    cm_ring_state r = ring[w.func];
    bit held = r.held_open && w.addr == r.held_addr && w.at == CM_AT_UNTRANSLATED &&
        t.len() == 16;
    r.held_open = 0;
    if (!held) return 0;
    w.kind  = HOST_ENTRY;
    w.index = -1;
    count_entry(r, w, t);
    return 1;
  endfunction

  // Counts and logs an entry's words for the entropy check
  function void count_entry(cm_ring_state r, cm_host_write w, cm_tx_tlp t);
    string hex = "";
    if (!in_flr[w.func]) r.stat_entries++;
    entries_seen++;
    ring_bytes += 64;
    for (int d = 0; d < t.payload.size(); d++)
    for (int b = 0; b < 4; b++) hex = {hex, $sformatf("%02h", t.payload[d][8*b+:8])};
    $fdisplay(entropy_fd, "E %0d %0d %0d %0d 17 00000040 %s ring", epoch, w.func, w.cycle, w.cycle,
              hex);
  endfunction

  // Writes taken before a stop may still be on their way
  function bit stopped_long(cm_ring_state r);
    return r.stop_cycle >= 0 && vif.cycle > r.stop_cycle + grace;
  endfunction

  function void entry(cm_host_write w, cm_tx_tlp t);
    cm_ring_state r = ring[w.func];
    bit [63:0] expected = r.base + 64 * ((r.entries) % r.slots());
    string where = $sformatf("VF %0d entry %0d", w.func, r.entries);
    w.kind  = HOST_ENTRY;
    w.index = r.entries;
    if (t.len() != 16 || t.hdr[1][7:0] != 8'hFF)
      fail($sformatf("%s: %0d DW, byte enables %h", where, t.len(), t.hdr[1][7:0]));
    if (w.at == CM_AT_TRANSLATED && !vif.ats_en[w.func] && !xlat_agent)
      fail($sformatf("%s: translated write while ATS is off", where));
    else if (w.at != CM_AT_UNTRANSLATED && w.at != CM_AT_TRANSLATED)
      fail($sformatf("%s: AT %b", where, w.at));
    if (w.addr != expected && w.at != CM_AT_TRANSLATED)
      fail($sformatf("%s at %h, expected %h (base %h, k %0d)", where, w.addr, expected, r.base, r.k
           ));
    if (r.entries - r.consumed >= r.slots() - 1)
      fail($sformatf("%s written with the ring full (consumer count %0d)", where, r.consumed));
    if (r.status_wb_seen) fail($sformatf("%s after the shutdown write-back", where));
    else if (r.stop_read) fail($sformatf("%s after a RING_STATUS read showed the shutdown", where));
    else if (!r.enable && stopped_long(r)) fail($sformatf("%s long after the ring stopped", where));
    else if (!r.enable && r.stop_cycle < 0) fail($sformatf("%s of a ring never enabled", where));
    if (master_off_since[w.func] >= 0 && vif.cycle > master_off_since[w.func] + grace)
      fail($sformatf("%s with bus mastering off since cycle %0d", where, master_off_since[w.func]));
    if (r.entries - r.consumed == r.slots() - 2) full_stops++;
    r.entries++;
    count_entry(r, w, t);
  endfunction

  function void write_back(cm_host_write w, cm_tx_tlp t);
    cm_ring_state r = ring[w.func];
    bit [31:0] index = t.payload.size() > 0 ? t.payload[0] : 0;
    bit [31:0] status = t.payload.size() > 1 ? t.payload[1] : 0;
    longint count;
    longint fresh;
    string where = $sformatf("VF %0d write-back %0d", w.func, r.stat_wbs);
    w.kind = HOST_WRITE_BACK;
    write_backs_seen++;
    if (t.len() != 2 || t.hdr[1][7:0] != 8'hFF)
      fail($sformatf("%s: %0d DW, byte enables %h", where, t.len(), t.hdr[1][7:0]));
    if (w.at != CM_AT_UNTRANSLATED) fail($sformatf("%s: AT %b", where, w.at));
    if (w.addr == r.wb_next) r.wb_addr = r.wb_next;
    if (r.status_wb_seen) fail($sformatf("%s after the shutdown write-back", where));
    else if (!r.enable && stopped_long(r)) fail($sformatf("%s long after the ring stopped", where));
    else if (!r.enable && r.stop_cycle < 0) fail($sformatf("%s of a ring never enabled", where));
    if (master_off_since[w.func] >= 0 && vif.cycle > master_off_since[w.func] + grace)
      fail($sformatf("%s with bus mastering off since cycle %0d", where, master_off_since[w.func]));
    if (!in_flr[w.func]) r.stat_wbs++;

    // Producer index: every entry it reports has arrived
    count = r.reported + ((index - r.reported) % r.slots() + r.slots()) % r.slots();
    fresh = count - r.reported;
    if (index >= r.slots() || count > r.entries)
      fail($sformatf(
           "%s reports producer %0d, %0d entries received, %0d reported before",
           where,
           index,
           r.entries,
           r.reported
           ));
    else if (fresh > CM_WB_ENTRIES) fail($sformatf("%s reports %0d entries at once", where, fresh));
    else r.reported = count;
    if (r.reported < r.entries) lagging_wbs++;
    if (fresh > r.largest_report) r.largest_report = fresh;

    // Status: running, or the cause of the shutdown it follows
    if (vif.ats_en[w.func]) status[CM_RING_ST_XLAT_WAIT] = 0;
    if (status == 32'h1) begin
      if (r.cause != CM_CAUSE_NONE && stopped_long(r))
        fail($sformatf("%s says running long after a shutdown (cause %0d)", where, r.cause));
      if (fresh == 0 && r.running && r.status_known)
        fail($sformatf("%s reports no new entry", where));
      if (r.thresh != 0) begin
        r.thresh_count += fresh;
        if (r.thresh_count >= r.thresh) begin
          r.thresh_count = 0;
          request(w.func, CM_VEC_THRESH);
        end
      end
    end else if (status[0] == 0 && status[3:1] != 0 && status[31:4] == 0) begin
      if (r.cause == CM_CAUSE_NONE && status[3:1] >= CM_CAUSE_XLAT_W && vif.ats_en[w.func])
        shut_down(w.func, status[3:1]);
      if (status[3:1] != r.cause)
        fail($sformatf("%s: status %h, expected cause %0d", where, status, r.cause));
      r.status_wb_seen = 1;
      if (!in_flr[w.func]) r.stat_shutdowns++;
      request(w.func, CM_VEC_RING_ERR);
    end else fail($sformatf("%s: status %h, expected %h", where, status, r.status()));
  endfunction

  // An MSI-X request of a ring, made when its write-back was taken
  function void request(int f, int v);
    if (!in_flr[f]) ring[f].stat_requests++;
    msix[f].events[v]++;
    msix[f].pending[v] = 1;
  endfunction

  function void message(cm_host_write w, cm_tx_tlp t);
    cm_msix_state m = msix[w.func];
    int v = -1;
    string where;
    w.kind = HOST_MESSAGE;
    for (int i = 0; i < 2; i++) if (w.addr == m.addr[i] || w.addr == m.addr_old[i]) v = i;
    where = $sformatf("function %0d message to %h", w.func, w.addr);
    if (v < 0) begin
      fail($sformatf("%s matches no table entry", where));
      return;
    end
    w.index = v;
    messages_seen++;
    m.messages[v]++;
    m.pending[v] = 0;
    if (t.len() != 1 || t.hdr[1][7:0] != 8'h0F)
      fail($sformatf("%s: %0d DW, byte enables %h", where, t.len(), t.hdr[1][7:0]));
    if (w.at != CM_AT_UNTRANSLATED) fail($sformatf("%s: AT %b", where, w.at));
    if (t.payload.size() == 0 || !(t.payload[0] == m.data[v] || t.payload[0] == m.data_old[v]))
      fail($sformatf("%s: data %h, table holds %h", where, t.payload[0], m.data[v]));
    if (m.blocked_since[v] >= 0 && vif.cycle > m.blocked_since[v] + block_grace)
      fail($sformatf("%s, vector %0d blocked since cycle %0d", where, v, m.blocked_since[v]));
    if (!m.events_open[v] && m.messages[v] > m.events[v])
      fail($sformatf(
           "%s: %0d messages for %0d events of vector %0d", where, m.messages[v], m.events[v], v));
  endfunction

  // REGISTER READS
  function bit host_register(int f, bit [15:0] off);
    if (off == CM_FN_MSGS) return 1;
    if (off >= CM_REGION_MSIX && off < CM_REGION_MSIX + 16'h20) return 1;
    if (off == CM_PBA_LO || off == CM_PBA_HI) return 1;
    return f != 0 && off >= CM_RING_BASE_LO && off <= CM_RING_SHUTDOWNS;
  endfunction

  // Counters that change with host traffic are bounded by what arrived
  // before the read and what arrived before its completion
  function longint counter(int f, bit [15:0] off);
    cm_ring_state r = ring[f];
    case (off)
      CM_FN_MSGS: return msix[f].total();
      CM_RING_PROD: return r.entries;
      CM_RING_ENTRIES: return r.stat_entries;
      CM_RING_WBS: return r.stat_wbs;
      CM_RING_MSGS: return r.stat_requests;
      CM_RING_SHUTDOWNS: return r.stat_shutdowns;
      default: return -1;
    endcase
  endfunction

  function void read_arrival(cm_expect e, int w, bit [15:0] off);
    int f = e.req.func;
    e.host_read[w] = 1;
    e.host_off[w] = off;
    e.host_low[w] = counter(f, off);
    e.host_flr = in_flr[f];
    fixed_value(f, off, e.host_mask[w], e.host_value[w]);
  endfunction

  function void fixed_value(int f, bit [15:0] off, output bit [31:0] mask, output bit [31:0] value);
    cm_ring_state r = ring[f];
    cm_msix_state m = msix[f];
    mask  = 0;
    value = 0;
    if (off >= CM_REGION_MSIX && off < CM_REGION_MSIX + 16'h20) begin
      int v = (off - CM_REGION_MSIX) / CM_MSIX_ENTRY_BYTES;
      mask = 32'hFFFF_FFFF;
      case (off[3:0])
        CM_MSIX_ADDR_LO[3:0]: value = m.addr[v][31:0];
        CM_MSIX_ADDR_HI[3:0]: value = m.addr[v][63:32];
        CM_MSIX_DATA[3:0]: value = m.data[v];
        default: value = {31'd0, m.mask[v]};
      endcase
      return;
    end
    if (off == CM_PBA_HI) begin
      mask = 32'hFFFF_FFFF;
      return;
    end
    if (off == CM_PBA_LO) begin
      mask = 32'hFFFF_FFFC;
      for (int v = 0; v < 2; v++) begin
        if (m.blocked_since[v] >= 0 && vif.cycle > m.blocked_since[v] + block_grace &&
            !m.events_open[v]) begin
          mask[v]  = 1;
          value[v] = m.pending[v];
        end
      end
      return;
    end
    if (f == 0) return;
    case (off)
      CM_RING_BASE_LO: value = r.base[31:0];
      CM_RING_BASE_HI: value = r.base[63:32];
      CM_RING_SIZE: value = r.size;
      CM_RING_CTRL: value = r.enable;
      CM_RING_CONS: value = r.cons;
      CM_RING_WB_LO: value = r.wb_next[31:0];
      CM_RING_WB_HI: value = r.wb_next[63:32];
      CM_RING_THRESH: value = r.thresh;
      CM_RING_STATUS: value = r.status();
      CM_RING_FAULT_LO, CM_RING_FAULT_HI: value = 0;
      default: return;
    endcase
    mask = 32'hFFFF_FFFF;
    if (off == CM_RING_STATUS && (!r.status_known || r.stop_cycle >= 0 && !stopped_long(r)))
      mask = 0;

    // Translation faults shut rings down without the model knowing
    if (off == CM_RING_STATUS && vif.ats_en[f]) mask = 0;
    if ((off == CM_RING_FAULT_LO || off == CM_RING_FAULT_HI) && r.ats_seen) mask = 0;
  endfunction

  function void read_done(cm_expect e, int w, bit [31:0] value);
    int f = e.req.func;
    bit [15:0] off = e.host_off[w];
    longint low = e.host_low[w];
    longint high = counter(f, off);
    string what = $sformatf("function %0d register %h", f, off);

    // A shutdown is counted before its write-back is sent
    if (off == CM_RING_SHUTDOWNS) high = ring[f].shutdowns_decided;
    if (off == CM_RING_SHUTDOWNS && vif.ats_en[f]) high = longint'(32'hFFFF_FFFF);
    if (e.host_flr || in_flr[f]) return;

    // Every entry written before the shutdown has arrived by now
    if (off == CM_RING_STATUS && f != 0 && value[3:1] != 0 && !value[0] && ring[f].enable)
      ring[f].stop_read = 1;
    if ((value & e.host_mask[w]) != (e.host_value[w] & e.host_mask[w])) begin
      fail($sformatf(
           "%s reads %h, expected %h under mask %h", what, value, e.host_value[w], e.host_mask[w]));
      return;
    end
    if (low < 0 || high < low) return;
    if (off == CM_RING_PROD) begin
      cm_ring_state r = ring[f];
      longint ahead = ((value - low) % r.slots() + r.slots()) % r.slots();
      ordered_reads++;
      if (value >= r.slots() || low + ahead > high)
        fail($sformatf(
             "%s: producer %0d passes the writes it counts (%0d to %0d received)",
             what,
             value,
             low,
             high
             ));
      return;
    end
    stat_reads++;
    if (value < low[31:0] || value > high[31:0])
      fail(
          $sformatf(
          "%s reads %0d, host saw %0d at the read and %0d at its completion", what, value, low, high
          ));
  endfunction

  // QUIESCENT CHECKS
  function void final_checks();
    for (int f = 1; f < CM_NFUNC; f++) begin
      cm_ring_state r = ring[f];
      if (r.running && r.entries > r.reported && !in_flr[f] && vif.bus_master_en[f])
        fail($sformatf(
             "VF %0d: %0d entries never reported by a write-back", f, r.entries - r.reported));
      if (r.cause != CM_CAUSE_NONE && !r.status_wb_seen && r.enable && vif.bus_master_en[f])
        fail($sformatf("VF %0d: no write-back after its shutdown", f));
    end
    for (int f = 0; f < CM_NFUNC; f++) begin
      for (int v = 0; v < 2; v++) begin
        if (msix[f].pending[v] && msix[f].blocked_since[v] < 0 && !in_flr[f])
          fail($sformatf("function %0d vector %0d: event with no message", f, v));
      end
    end
  endfunction

  function void summary();
    $display(
        "host: %0d ring entries (%0d bytes), %0d write-backs (%0d behind a later entry), %0d messages, %0d full stops, %0d producer reads, %0d counter reads, %0d mismatches",
        entries_seen, ring_bytes, write_backs_seen, lagging_wbs, messages_seen, full_stops,
        ordered_reads, stat_reads, errors);
  endfunction
endclass
