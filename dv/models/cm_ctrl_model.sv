// Credit classes, in the order of the limit ports
typedef enum int {
  CRED_PH,
  CRED_PD,
  CRED_NPH,
  CRED_NPD,
  CRED_CPLH,
  CRED_CPLD
} cred_e;

class cm_credit_return;
  longint due;
  int     kind;
  int     amount;
endclass

// A TLP of the host agent, given as whole RX beats
class cm_rx_beats extends cm_req;
  bit [127:0] beats[$];

  // Declared so that callers can pass a label, which the implicit constructor does not take
  function new(string label = "");
    super.new(label);
  endfunction
endclass

class cm_ctrl_model;
  virtual cm_top_if vif;
  cm_ref_model ref_model;
  cm_host_agent host_agent;
  cm_host_mem host_mem;

  // SETTINGS
  int tx_ready_pct = 100;
  int err_ready_pct = 100;
  int rx_gap_pct = 0;
  int np_allowance_pct = 50;
  int credit_init[6] = '{32, 256, 32, 256, 32, 256};
  bit credit_inf[6] = '{1, 1, 1, 1, 1, 1};
  int return_min = 4;  // cycles from the header beat to the DUT seeing the credit
  int return_max = 40;
  bit other_tlps_allowed = 0;
  bit [3:0] silent_sources;  // sources that never give a sample
  int latency_bound = 2000;
  bit ded_possible;  // the test injects double errors, so a read may lose every word
  bit old_words_ok;  // a known-answer rerun leaves earlier words in the pools, readable without the delivering flag
  int exact_margin = 100;  // decode time allowed before a held read counts as waiting
  bit drive_in_reset;  // present RX beats while rst_n is asserted
  int reset_hold_limit = 64;  // cycles from rst_n rising to rx_ready rising
  longint stall_start[$];  // tx_ready held low from each start for its length
  int stall_length[$];

  // Condition under which the read bound holds
  int bound_cplh = 8;
  int bound_cpld = 32;  // eight completions of 16 DW
  int bound_return = 64;

  // STATE
  int limit[6];
  int consumed[6];
  cm_credit_return returns[$];
  cm_req np_queue[$];
  cm_req p_queue[$];
  cm_req burst[$];  // driven in order with burst_gap idle cycles between TLPs
  int burst_gap;
  cm_expect outstanding[bit [25:0]];
  bit reserved[bit [25:0]];
  cm_err_exp err_pending[$];
  bit err_overflowed[int];
  int internal_allowed[int];  // func * 8 + type
  int internal_seen[int];
  bit internal_overflowed[int];
  int np_after_fall;
  int epoch;
  int entropy_fd;
  longint reset_release;

  // RESULTS
  int errors;
  int cpls_checked;
  int window_cpls;
  int window_bytes;
  int busy_seen;
  int expired_seen;
  int reg_reads_checked;
  int err_exact;
  int err_overflow_records;
  int internal_records;
  int err_folded;  // overflowed errors of a function above 32 found in the PF's record
  int reset_seen;
  int flr_either_ur;  // requests next to an FLR edge, answered as in FLR
  int flr_either_kept;  // and answered as outside it
  int zero_word_checked;
  int busy_exact_checked;
  int tlps_sent;
  int np_in_allowance;
  int lost_at_reset;
  longint window_latency_max;
  longint window_latency_accept_max;
  longint other_latency_max;
  longint rx_stall_max;
  longint reset_hold_max;
  longint credit_stall_cycles;
  longint window_wait_max;  // to the accepted first beat, cycles with tx_ready low left out

  // Cycles with tx_ready low up to each cycle, kept for as long as a read can wait
  localparam int LOW_RING = 1 << 16;
  longint tx_low_total;
  longint tx_low_upto[LOW_RING];

  function new(virtual cm_top_if vif, cm_ref_model ref_model, string entropy_log);
    this.vif = vif;
    this.ref_model = ref_model;
    host_agent = new();
    entropy_fd = $fopen(entropy_log, "w");
    host_mem = new(vif, ref_model, entropy_fd);
    ref_model.host_mem = host_mem;
  endfunction

  function void fail(string message);
    errors++;
    $error("[%0d] %s", vif.cycle, message);
    if (errors >= 25) $fatal(1, "too many mismatches");
  endfunction

  function int modulus(int kind);
    return (kind % 2 == 0) ? 256 : 4096;
  endfunction

  // CREDIT SETTINGS
  function bit read_bound_holds();
    bit header_ok = credit_inf[CRED_CPLH] || credit_init[CRED_CPLH] >= bound_cplh;
    bit data_ok = credit_inf[CRED_CPLD] || credit_init[CRED_CPLD] >= bound_cpld;
    return header_ok && data_ok && return_max <= bound_return;
  endfunction

  // Completion credits drawn inside the condition of the read bound
  function void random_credits();
    credit_inf[CRED_CPLH]  = $urandom_range(3) == 0;
    credit_inf[CRED_CPLD]  = $urandom_range(3) == 0;
    credit_init[CRED_CPLH] = $urandom_range(32, bound_cplh);
    credit_init[CRED_CPLD] = $urandom_range(256, bound_cpld);
    return_min             = $urandom_range(16, 1);
    return_max             = $urandom_range(bound_return, return_min);
  endfunction

  // Finite completion credits, each returned within the given window
  function void finite_cpl_credits(int headers, int data, int min_return, int max_return);
    credit_inf[CRED_CPLH]  = 0;
    credit_inf[CRED_CPLD]  = 0;
    credit_init[CRED_CPLH] = headers;
    credit_init[CRED_CPLD] = data;
    return_min             = min_return;
    return_max             = max_return;
  endfunction

  function string credit_text();
    return $sformatf(
        "CplH %s, CplD %s, credits back after %0d to %0d cycles, read bound %s",
        credit_inf[CRED_CPLH] ? "infinite" : $sformatf(
            "%0d", credit_init[CRED_CPLH]
        ),
        credit_inf[CRED_CPLD] ? "infinite" : $sformatf(
            "%0d", credit_init[CRED_CPLD]
        ),
        return_min,
        return_max,
        read_bound_holds() ? "asserted" : "measured only"
    );
  endfunction

  // Internal errors carry no header, so a test declares those it causes
  function void expect_internal(int func, int err_type, int count);
    int k = func * 8 + err_type;
    if (!internal_allowed.exists(k)) internal_allowed[k] = 0;
    internal_allowed[k] += count;
  endfunction

  // QUEUES FOR THE GUESTS
  function bit [25:0] key(bit [15:0] rid, bit [9:0] tag);
    return {rid, tag};
  endfunction

  function bit tag_free(bit [15:0] rid, bit [9:0] tag);
    return !reserved.exists(key(rid, tag));
  endfunction

  function int inflight(bit [15:0] rid);
    int count = 0;
    foreach (reserved[k]) if (k[25:10] == rid) count++;
    return count;
  endfunction

  function void enqueue(cm_req r);
    if (r.is_np()) begin
      reserved[key(r.rid, r.tag)] = 1;
      np_queue.push_back(r);
    end else p_queue.push_back(r);
  endfunction

  // Queued whole, so that the RX loop takes every TLP of the burst in one go
  function void enqueue_burst(cm_req list[$], int gap = 0);
    burst_gap = gap;
    foreach (list[i]) begin
      if (list[i].is_np()) reserved[key(list[i].rid, list[i].tag)] = 1;
      burst.push_back(list[i]);
    end
  endfunction

  function bit idle();
    return np_queue.size() == 0 && p_queue.size() == 0 && burst.size() == 0 &&
        reserved.size() == 0;
  endfunction

  // RESET
  task drive_reset_values();
    vif.rx_valid  <= 0;
    vif.rx_sop    <= 0;
    vif.rx_eop    <= 0;
    vif.rx_data   <= '0;
    vif.rx_func   <= '0;
    vif.tx_ready  <= 0;
    vif.err_ready <= 0;
    for (int k = 0; k < 6; k++) begin
      limit[k] = credit_init[k] % modulus(k);
      consumed[k] = 0;
    end
    returns.delete();
    drive_limits();
  endtask

  function void drive_limits();
    vif.cred_ph_limit   <= limit[CRED_PH];
    vif.cred_pd_limit   <= limit[CRED_PD];
    vif.cred_nph_limit  <= limit[CRED_NPH];
    vif.cred_npd_limit  <= limit[CRED_NPD];
    vif.cred_cplh_limit <= limit[CRED_CPLH];
    vif.cred_cpld_limit <= limit[CRED_CPLD];
    vif.cred_ph_inf     <= credit_inf[CRED_PH];
    vif.cred_pd_inf     <= credit_inf[CRED_PD];
    vif.cred_nph_inf    <= credit_inf[CRED_NPH];
    vif.cred_npd_inf    <= credit_inf[CRED_NPD];
    vif.cred_cplh_inf   <= credit_inf[CRED_CPLH];
    vif.cred_cpld_inf   <= credit_inf[CRED_CPLD];
  endfunction

  // Everything in flight is lost when rst_n is asserted
  function void flush_for_reset();
    lost_at_reset += outstanding.size();
    outstanding.delete();
    reserved.delete();
    np_queue.delete();
    p_queue.delete();
    burst.delete();
    err_pending.delete();
    err_overflowed.delete();
    ref_model.reset();
    host_agent.on_reset();
    host_mem.reset();
    epoch++;
  endfunction

  // RX
  // Agent TLPs are not requests, so the reference model does not see them
  task drive_tlp(cm_req r, bit from_agent = 0);
    int lead = (r.prefixes != 0) ? 1 : 0;  // prefix beat ahead of the header
    int beats = lead + 1 + r.data_beats();
    cm_expect e;
    cm_rx_beats raw;
    if ($cast(raw, r)) begin
      lead  = 0;
      beats = raw.beats.size();
    end
    for (int b = 0; b < beats; b++) begin
      vif.rx_valid <= 1;
      vif.rx_sop   <= b == 0;
      vif.rx_eop   <= b == beats - 1;
      if (raw != null) vif.rx_data <= raw.beats[b];
      else if (b < lead) vif.rx_data <= r.prefix_beat();
      else vif.rx_data <= (b == lead) ? r.header() : r.data_beat(b - lead - 1);
      vif.rx_func  <= r.func;
      do @(posedge vif.clk); while (!(vif.rst_n && vif.rx_ready) && (vif.rst_n || drive_in_reset));
      if (!vif.rst_n) begin
        r.dropped = 1;
        vif.rx_valid <= 0;
        return;
      end
      if (b == lead && from_agent) begin
        r.arrival = vif.cycle;
        r.epoch   = epoch;
      end else if (b == lead) begin
        cm_err_exp new_errors[$];
        r.arrival = vif.cycle;
        r.epoch = epoch;
        e = ref_model.accept(r, new_errors);
        foreach (new_errors[i]) err_pending.push_back(new_errors[i]);
        if (e.np) outstanding[key(r.rid, r.tag)] = e;
      end
    end
    tlps_sent++;
    vif.rx_valid <= 0;
    vif.rx_sop   <= 0;
    vif.rx_eop   <= 0;
  endtask

  task rx_loop();
    forever begin
      bit np_go;
      cm_req r;
      @(posedge vif.clk);
      if (!vif.rst_n && !drive_in_reset) continue;
      if (vif.rx_np_ok) np_after_fall = 0;
      if (rx_gap_pct > 0 && $urandom_range(99) < rx_gap_pct) continue;
      if (host_agent.next_rx(r)) begin
        drive_tlp(r, 1);
        continue;
      end
      if (burst.size() > 0) begin
        drive_burst();
        continue;
      end
      np_go = np_queue.size() > 0 &&
          (vif.rx_np_ok || (np_after_fall < 2 && $urandom_range(99) < np_allowance_pct));
      if (np_go && (p_queue.size() == 0 || $urandom_range(1))) begin
        r = np_queue.pop_front();
        if (!vif.rx_np_ok) begin
          np_after_fall++;
          np_in_allowance++;
        end
      end else if (p_queue.size() > 0) r = p_queue.pop_front();
      else continue;
      drive_tlp(r);
      if (r.dropped && r.is_np()) reserved.delete(key(r.rid, r.tag));
    end
  endtask

  // The next TLP's first beat is placed in the same time step as the idle
  // values that drive_tlp leaves behind, and overrides them
  task drive_burst();
    bit first = 1;
    while (burst.size() > 0) begin
      cm_req r = burst.pop_front();
      if (!first) repeat (burst_gap) @(posedge vif.clk);
      first = 0;
      drive_tlp(r);
      if (r.dropped && r.is_np()) reserved.delete(key(r.rid, r.tag));
    end
  endtask

  // Watches rx_ready stalls and the reset edges
  task rx_watch();
    longint stall = 0;
    bit was_reset = 1;
    bit opened = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (!was_reset) flush_for_reset();
        was_reset = 1;
        opened = 0;
        stall = 0;
        continue;
      end
      if (was_reset) reset_release = vif.cycle;
      was_reset = 0;

      // The first rise of rx_ready ends the reset hold, which has its own limit
      if (!opened) begin
        if (!vif.rx_ready) continue;
        opened = 1;
        if (vif.cycle - reset_release > reset_hold_max) reset_hold_max = vif.cycle - reset_release;
        if (vif.cycle - reset_release > reset_hold_limit)
          fail($sformatf("rx_ready first high %0d cycles after reset", vif.cycle - reset_release));
      end
      if (vif.rx_valid && !vif.rx_ready) stall++;
      else stall = 0;
      if (stall > rx_stall_max) rx_stall_max = stall;
      if (stall == 9) fail("rx_ready low for more than 8 cycles with a beat waiting");
    end
  endtask

  // CREDITS
  function int required(cm_tx_tlp t, output int header_kind);
    int data_credits = t.has_data() ? (t.len() + 3) / 4 : 0;
    if (t.is_cpl()) header_kind = CRED_CPLH;
    else if (t.has_data() || t.typ() [4:3] == 2'b10) header_kind = CRED_PH;
    else header_kind = CRED_NPH;
    return data_credits;
  endfunction

  function bit fits(int kind, int amount);
    int m = modulus(kind);
    if (credit_inf[kind] || amount == 0) return 1;
    return ((limit[kind] - (consumed[kind] + amount)) % m + m) % m <= m / 2;
  endfunction

  // Credits beyond those returned, as a controller with more buffer space gives
  function void grant(int kind, int amount);
    limit[kind] = (limit[kind] + amount) % modulus(kind);
  endfunction

  function void consume(int kind, int amount);
    cm_credit_return c;
    if (amount == 0) return;
    consumed[kind] = (consumed[kind] + amount) % modulus(kind);
    if (credit_inf[kind]) return;
    c = new();
    c.due = vif.cycle + $urandom_range(return_max, return_min) - 1;
    c.kind = kind;
    c.amount = amount;
    returns.push_back(c);
  endfunction

  task credit_loop();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        for (int k = 0; k < 6; k++) begin
          limit[k] = credit_init[k] % modulus(k);
          consumed[k] = 0;
        end
        returns.delete();
        drive_limits();
        continue;
      end
      for (int i = returns.size() - 1; i >= 0; i--) begin
        if (returns[i].due <= vif.cycle) begin
          limit[returns[i].kind] = (limit[returns[i].kind] + returns[i].amount) %
              modulus(returns[i].kind);
          returns.delete(i);
        end
      end
      drive_limits();
    end
  endtask

  // TX
  function void stall_tx(longint start, int length);
    stall_start.push_back(start);
    stall_length.push_back(length);
  endfunction

  function bit stalled(longint cycle);
    foreach (stall_start[i])
    if (cycle >= stall_start[i] && cycle < stall_start[i] + stall_length[i]) return 1;
    return 0;
  endfunction

  // Cycles after arrival up to the first beat, leaving out those with tx_ready low
  function longint tx_wait(longint arrival, longint sop_cycle);
    return sop_cycle - arrival - (tx_low_upto[sop_cycle%LOW_RING] - tx_low_upto[arrival%LOW_RING]);
  endfunction

  task tx_loop();
    cm_tx_tlp t;
    int       dw_left;
    bit       presented;
    longint   first_cycle;
    bit       ready;
    forever begin
      @(posedge vif.clk);
      if (!vif.tx_ready) tx_low_total++;
      tx_low_upto[vif.cycle%LOW_RING] = tx_low_total;
      if (!vif.rst_n) begin
        t = null;
        presented = 0;
        vif.tx_ready <= 0;
        continue;
      end
      ready = $urandom_range(99) < tx_ready_pct;
      vif.tx_ready <= ready && !stalled(vif.cycle + 1);
      host_mem.watch_sideband();
      if (t == null && vif.tx_valid && vif.tx_sop && !presented) begin
        cm_tx_tlp probe = new();
        int header_kind;
        int data_credits;
        presented   = 1;
        first_cycle = vif.cycle;
        for (int w = 0; w < 4; w++) probe.hdr[w] = vif.tx_data[32*w+:32];
        data_credits = required(probe, header_kind);
        if (!fits(header_kind, 1) || !fits(header_kind + 1, data_credits))
          fail($sformatf("TLP %h started beyond its credit limit", probe.hdr[0]));
      end
      if (!(vif.tx_valid && vif.tx_ready)) continue;
      if (t == null) begin
        int header_kind;
        int data_credits;
        if (!vif.tx_sop) begin
          fail("TX beat without tx_sop outside a TLP");
          continue;
        end
        t = new();
        for (int w = 0; w < 4; w++) t.hdr[w] = vif.tx_data[32*w+:32];
        t.first_cycle = presented ? first_cycle : vif.cycle;
        t.sop_cycle = vif.cycle;
        presented = 0;
        if (!t.four_dw() && t.hdr[3] != 0) fail("3-DW header with bits 127:96 set");
        data_credits = required(t, header_kind);
        consume(header_kind, 1);
        consume(header_kind + 1, data_credits);
        dw_left = t.has_data() ? t.len() : 0;
        if (dw_left == 0) begin
          if (!vif.tx_eop) fail("TLP without data lacks tx_eop on its header beat");
          tx_done(t);
          t = null;
        end else if (vif.tx_eop) begin
          fail("tx_eop on the header beat of a TLP with data");
          t = null;
        end
        continue;
      end
      if (vif.tx_sop) fail("tx_sop inside a TLP");
      for (int w = 0; w < 4; w++) begin
        if (dw_left > 0) begin
          t.payload.push_back(vif.tx_data[32*w+:32]);
          dw_left--;
        end else if (vif.tx_data[32*w+:32] != 0) fail("unused DW of the last TX beat not zero");
      end
      if ((dw_left == 0) != vif.tx_eop) fail("tx_eop does not match the TLP length");
      if (dw_left == 0 || vif.tx_eop) begin
        tx_done(t);
        t = null;
      end
    end
  endtask

  function void tx_done(cm_tx_tlp t);
    if (t.is_cpl()) check_cpl(t);
    else if (t.is_translation_request() && host_agent.take_request(t)) return;
    else if (t.is_posted() || t.typ() [4:3] == 2'b10) begin
      host_agent.on_posted(t);
      host_mem.receive(t);
    end else if (!other_tlps_allowed) fail($sformatf("unexpected TLP on TX, DW0 %h", t.hdr[0]));
  endfunction

  // COMPLETION CHECKS
  function void check_cpl(cm_tx_tlp t);
    bit [25:0] k = key(t.cpl_rid(), t.tag());
    cm_expect e;
    cm_req r;
    string what;
    if (!outstanding.exists(k)) begin
      fail($sformatf(
           "unsolicited or duplicate completion, RID %h tag %0d status %0d",
           t.cpl_rid(),
           t.tag(),
           t.cpl_status()
           ));
      return;
    end
    e = outstanding[k];
    r = e.req;
    r.cpl_status = t.cpl_status();
    outstanding.delete(k);
    reserved.delete(k);
    cpls_checked++;
    what = r.describe();
    if (e.flr_either) flr_answer(e, t.cpl_status());
    if (t.fmt() != (e.with_data ? CM_FMT_3DW_D : CM_FMT_3DW))
      fail($sformatf("%s: completion Fmt %0b", what, t.fmt()));
    if (t.cpl_status() != e.status)
      fail($sformatf("%s: status %0d, expected %0d", what, t.cpl_status(), e.status));
    if (t.hdr[1][12]) fail($sformatf("%s: BCM set", what));
    if (e.check_cid && t.cpl_cid() != e.cid)
      fail($sformatf("%s: completer ID %h, expected %h", what, t.cpl_cid(), e.cid));
    if (t.tc() != r.tc || t.attr() != r.attr)
      fail($sformatf("%s: TC %0d attr %0b, expected %0d %0b", what, t.tc(), t.attr(), r.tc, r.attr
           ));
    if (t.hdr[0][17:14] != 0 || t.hdr[0][11:10] != 0)
      fail($sformatf("%s: LN/TH/TD/EP/AT set in DW0 %h", what, t.hdr[0]));
    if (e.check_bc_la && (t.cpl_bc() != e.bc || t.cpl_la() != e.la))
      fail($sformatf(
           "%s: byte count %0d lower address %h, expected %0d %h",
           what,
           t.cpl_bc(),
           t.cpl_la(),
           e.bc,
           e.la
           ));
    r.done = 1;
    if (!e.window && t.first_cycle - r.arrival > other_latency_max)
      other_latency_max = t.first_cycle - r.arrival;
    if (!e.with_data) begin
      if (t.hdr[0][9:0] != 0) fail($sformatf("%s: Cpl with Length %0d", what, t.hdr[0][9:0]));
      return;
    end
    if (t.payload.size() > 0) r.first_dw = t.payload[0];
    if (t.len() != r.len) begin
      fail($sformatf("%s: CplD of %0d DW", what, t.len()));
      return;
    end
    if (e.window) check_window(e, t);
    else check_register(e, t);
  endfunction

  // Next to an FLR edge a UR for the FLR stands in for the expected answer,
  // and its error record is then required. Otherwise the record is dropped.
  function void flr_answer(cm_expect e, bit [2:0] status);
    cm_err_exp x = e.flr_error;
    if (status == CM_CPL_UR && e.status != CM_CPL_UR) begin
      flr_either_ur++;
      e.status = CM_CPL_UR;
      e.with_data = 0;
      e.check_cid = 0;
      ref_model.flr_refused(e);
      if (x != null) x.optional = 0;
      return;
    end
    flr_either_kept++;
    if (x == null) return;
    if (!x.optional) begin
      x.alt_type = -1;
      return;
    end
    foreach (err_pending[i])
    if (err_pending[i] == x) begin
      err_pending.delete(i);
      return;
    end
  endfunction

  function void check_register(cm_expect e, cm_tx_tlp t);
    for (int w = 0; w < 2 && w < t.payload.size(); w++) begin
      if (e.host_read[w]) host_mem.read_done(e, w, t.payload[w]);
      if ((t.payload[w] & e.reg_mask[w]) != (e.reg_value[w] & e.reg_mask[w]))
        fail($sformatf(
             "%s: DW%0d reads %h, expected %h under mask %h",
             e.req.describe(),
             w,
             t.payload[w],
             e.reg_value[w],
             e.reg_mask[w]
             ));
      if (e.reg_max[w] >= 0 && t.payload[w] > e.reg_max[w])
        fail($sformatf(
             "%s: DW%0d reads %0d, above %0d", e.req.describe(), w, t.payload[w], e.reg_max[w]));
    end
    reg_reads_checked++;
  endfunction

  function void check_window(cm_expect e, cm_tx_tlp t);
    cm_req r = e.req;
    bit [31:0] h = t.payload[0];
    int bytes = h[7:0];
    bit busy = h[CM_EH_BUSY];
    bit expired = h[CM_EH_EXPIRED];
    longint latency = t.first_cycle - r.arrival;
    longint wait_time = tx_wait(r.arrival, t.sop_cycle);
    string what = r.describe();
    string hex = "";

    window_cpls++;
    r.header_dw = h;
    if (latency > window_latency_max) window_latency_max = latency;
    if (t.sop_cycle - r.arrival > window_latency_accept_max)
      window_latency_accept_max = t.sop_cycle - r.arrival;
    if (wait_time > window_wait_max) window_wait_max = wait_time;
    if (read_bound_holds() && wait_time > latency_bound)
      fail($sformatf(
           "%s: first completion beat taken %0d cycles after arrival, %0d with tx_ready high",
           what,
           t.sop_cycle - r.arrival,
           wait_time
           ));
    if (bytes % 4 != 0 || bytes > 4 * (r.len - 1))
      fail($sformatf("%s: %0d valid bytes in a %0d-DW completion", what, bytes, r.len));
    if (h[31:20] != 0) fail($sformatf("%s: reserved header bits set, %h", what, h));
    e.seen = 1;
    e.busy = busy;
    e.expired = expired;
    e.reset = h[CM_EH_RESET];
    e.bytes = bytes;
    e.first_cycle = t.first_cycle;
    if (e.reset) begin
      reset_seen++;
      // A read past its deadline that is still being served when the FLR
      // starts carries both flags
      if (!ref_model.reset_flag_ok(e)) fail($sformatf("%s: reset flag without FLR or zeroize", what));
      else if (bytes != 0 || busy)
        fail($sformatf("%s: reset completion with header %h, expected empty", what, h));
    end

    // A read of 2 DW or more that neither was busy nor waited to its deadline
    // found its pool non-empty, or waited until it was
    if (r.len >= 2 && !busy && !expired && !e.reset) begin
      zero_word_checked++;
      if (ref_model.pools_empty)
        fail($sformatf("%s: completed before its deadline with every pool empty", what));
      else if (bytes == 0 && !ded_possible)
        fail($sformatf("%s: neither busy nor expired and no word delivered, header %h", what, h));
    end
    for (int s = 0; s < CM_NSRC; s++)
    if (silent_sources[s] && h[CM_EH_STATE_LO+2*s+:2] != CM_SRC_STARTUP)
      fail($sformatf("%s: silent source %0d in state %0d", what, s, h[CM_EH_STATE_LO+2*s+:2]));
    if (busy) begin
      busy_seen++;
      if (r.len == 1 || bytes != 0 || expired)
        fail($sformatf("%s: busy completion with header %h", what, h));
      if (e.held_func < e.limit_low && e.held_all < CM_HRT_ENTRIES)
        fail($sformatf(
             "%s: busy with %0d of the function's and %0d of all reads waiting, limit %0d",
             what,
             e.held_func,
             e.held_all,
             e.limit_low
             ));
    end
    if (expired) begin
      expired_seen++;
      if (r.len == 1) fail($sformatf("%s: header-only read expired", what));
      if (latency < CM_HRT_DEADLINE) fail($sformatf("%s: expired after %0d cycles", what, latency));
    end
    if (r.len == 1 && bytes != 0) fail($sformatf("%s: header-only read with data", what));
    if (bytes > 0 && !h[CM_EH_CND_OK] && !old_words_ok)
      fail($sformatf("%s: data while the conditioner is not delivering", what));
    for (int w = 1 + bytes / 4; w < r.len; w++)
    if (t.payload[w] != 0) fail($sformatf("%s: fill DW%0d is %h", what, w, t.payload[w]));
    for (int w = 1; w <= bytes / 4; w++)
    for (int b = 0; b < 4; b++) hex = {hex, $sformatf("%02h", t.payload[w][8*b+:8])};
    window_bytes += bytes;
    $fdisplay(entropy_fd, "E %0d %0d %0d %0d %0d %h %s", r.epoch, r.func, r.arrival, t.first_cycle,
              r.len, h, bytes > 0 ? hex : "-");
    ref_model.window_done(e, busy, expired, bytes / 4);
  endfunction

  // ERROR PORT
  task err_loop();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.err_ready <= 0;
        continue;
      end
      vif.err_ready <= $urandom_range(99) < err_ready_pct;
      if (vif.err_valid && vif.err_ready) check_err();
    end
  endtask

  function void check_err();
    int func = vif.err_func;
    int kind = vif.err_type;
    if (vif.err_overflow) begin
      bit found = 0;
      err_overflow_records++;
      ref_model.ovf_records++;
      ref_model.err_records++;
      if (vif.err_hdr_valid) fail("overflow record with a header");
      foreach (err_pending[i])
      if ((err_pending[i].err_type == kind || err_pending[i].alt_type == kind) &&
            (err_pending[i].func == func || (func == 0 && err_pending[i].func > CM_NVF)))
        found = 1;
      if (kind >= CM_ERR_CORR_INT && internal_allowed.exists(func * 8 + kind)) begin
        found = 1;
        internal_overflowed[func*8+kind] = 1;
      end
      if (!found)
        fail($sformatf("overflow record for function %0d type %0d with no error", func, kind));
      err_overflowed[func*8+kind] = 1;
      return;
    end
    ref_model.err_records++;
    if (!vif.err_hdr_valid && kind >= CM_ERR_CORR_INT) begin
      int k = func * 8 + kind;
      if (!internal_seen.exists(k)) internal_seen[k] = 0;
      if (internal_allowed.exists(k) && internal_seen[k] < internal_allowed[k]) begin
        internal_seen[k]++;
        internal_records++;
        return;
      end
    end
    foreach (err_pending[i]) begin
      cm_err_exp x = err_pending[i];
      if ((x.err_type == kind || x.alt_type == kind) && x.func == func && vif.err_hdr_valid &&
          vif.err_hdr == x.hdr) begin
        err_pending.delete(i);
        err_exact++;
        return;
      end
    end
    if (host_agent.take_error(func, kind, vif.err_hdr_valid, vif.err_hdr)) return;
    fail($sformatf(
         "unexpected error record: function %0d type %0d header valid %0d header %h",
         func,
         kind,
         vif.err_hdr_valid,
         vif.err_hdr
         ));
  endfunction

  // END OF TEST
  function void final_checks();
    foreach (outstanding[k]) fail($sformatf("no completion for %s", outstanding[k].req.describe()));
    foreach (err_pending[i]) begin
      cm_err_exp x = err_pending[i];
      if (x.optional) continue;
      if (err_overflowed.exists(x.func * 8 + x.err_type)) continue;

      // Pending bits exist for functions 0 to 32 only, so a function above
      // that overflows into the PF
      if (x.func > CM_NVF && err_overflowed.exists(x.err_type)) begin
        err_folded++;
        continue;
      end
      fail($sformatf("no error record (type %0d) for %s", x.err_type, x.req.describe()));
    end
    foreach (internal_allowed[k]) begin
      int seen = internal_seen.exists(k) ? internal_seen[k] : 0;
      if (seen != internal_allowed[k] && !(internal_overflowed.exists(
              k
          ) && seen < internal_allowed[k]))
        fail($sformatf(
             "%0d internal error records of function %0d type %0d, expected %0d",
             seen,
             k / 8,
             k % 8,
             internal_allowed[k]
             ));
    end
    if (ref_model.pools_empty) busy_exact_checks();
    host_agent.final_checks();
    errors += host_agent.errors;
    host_mem.final_checks();
    errors += host_mem.errors;
    $fclose(entropy_fd);
  endfunction

  // With every pool empty a held read keeps its entry until its deadline, so
  // the waiting reads ahead of a read are known once all have completed
  function void busy_exact_checks();
    cm_expect log[$] = ref_model.window_log;
    foreach (log[i]) begin
      cm_expect e = log[i];
      int held_func = 0;
      int held_all = 0;
      if (!e.seen || e.reset || e.req.len < 2) continue;
      for (int j = 0; j < i; j++) begin
        cm_expect p = log[j];
        if (!p.seen || p.busy || p.reset || p.req.len < 2 || p.req.epoch != e.req.epoch) continue;
        if (p.req.arrival >= e.req.arrival) continue;
        if (p.req.arrival + CM_HRT_DEADLINE <= e.req.arrival + exact_margin) continue;
        held_all++;
        if (p.req.func == e.req.func) held_func++;
      end
      if (held_func < e.limit_high && held_all < CM_HRT_ENTRIES) continue;
      busy_exact_checked++;
      if (!e.busy)
        fail($sformatf(
             "%s: not busy with %0d of the function's and %0d of all reads surely waiting, limit %0d",
             e.req.describe(),
             held_func,
             held_all,
             e.limit_high
             ));
    end
  endfunction

  function void summary();
    $display("controller: %0d TLPs sent, %0d completions checked (%0d window, %0d register)",
             tlps_sent, cpls_checked, window_cpls, reg_reads_checked);
    $display(
        "controller: %0d entropy bytes, %0d busy, %0d expired, %0d NP TLPs after rx_np_ok fell",
        window_bytes, busy_seen, expired_seen, np_in_allowance);
    $display("controller: %s", credit_text());
    $display(
        "controller: window latency max %0d cycles to first beat presented, %0d to accepted, %0d to accepted with tx_ready high (bound %0d %s), other completions %0d",
        window_latency_max, window_latency_accept_max, window_wait_max, latency_bound,
        read_bound_holds() ? "asserted" : "not asserted", other_latency_max);
    $display(
        "controller: %0d reset completions, %0d reads checked for words, %0d reads that had to be busy",
        reset_seen, zero_word_checked, busy_exact_checked);
    $display(
        "controller: %0d error records matched, %0d internal, %0d overflow records (%0d errors of a function above 32 in the PF's), rx stall max %0d",
        err_exact, internal_records, err_overflow_records, err_folded, rx_stall_max);
    $display(
        "controller: %0d reads lost at reset, rx_ready up %0d cycles after reset, %0d mismatches",
        lost_at_reset, reset_hold_max, errors);
    host_agent.summary();
    host_mem.summary();
  endfunction
endclass
