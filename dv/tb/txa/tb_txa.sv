class txa_tlp;
  int             port;
  int             serial;
  int             func;
  bit     [ 15:0] req_id;
  bit     [  9:0] tag;
  bit     [  2:0] tc;
  bit     [  2:0] attr;
  bit     [  2:0] status;
  bit     [  6:0] lower_addr;
  bit     [ 11:0] byte_count;
  int             len;
  bit             expired;
  bit             msg;
  bit     [  1:0] at;
  bit     [  3:0] fbe;
  bit     [  3:0] lbe;
  bit     [ 63:0] addr;
  bit     [ 15:0] dest;
  bit     [  2:0] cc;
  bit     [ 31:0] itag;
  bit     [127:0] beats                                                     [$];
  int             need_d;
  longint         done_cycle;
  bit             done;
  int             posted_before;  // posted TLPs taken in earlier cycles
  int             posted_upto;  // the same, with one taken in its own cycle
  bit             lost;  // its function was killed while it waited
  bit             in_flr;  // register completion of a request taken in FLR
endclass

module tb_txa;

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 5;
  localparam RXD = 0;
  localparam HRT = 1;
  localparam PST = 2;
  localparam NPR = 3;
  localparam EXP = 4;  // expired lane of the tracker

  localparam int CPL_PORTS[3] = '{RXD, HRT, EXP};

  localparam TYPES = 3;
  localparam CT_P = 0;
  localparam CT_NP = 1;
  localparam CT_CPL = 2;

  // Cycles from a last beat taken on a port until the arbiter may grant it.
  localparam LATENCY = 4;

  // A TLP granted before another became eligible shows its first beat within
  // this many beats on TX, so the other one is due after them.
  localparam DRAIN = 3;

  // Round robin lets each other port pass a due TLP once.
  localparam MAX_PASS = 3;

  // Credits the arbiter may have granted but not yet shown on TX.
  localparam MARGIN_H = 4;
  localparam MARGIN_D = 16;

  localparam STREAM_WARMUP = 100;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic             tx_valid;
  logic             tx_ready;
  logic             tx_sop;
  logic             tx_eop;
  logic [    127:0] tx_data;
  logic [      7:0] lim_h_port      [TYPES];
  logic [     11:0] lim_d_port      [TYPES];
  logic             inf_h_port      [TYPES];
  logic             inf_d_port      [TYPES];
  logic [PORTS-1:0] p_valid;
  logic [PORTS-1:0] p_ready;
  logic [PORTS-1:0] p_sop;
  logic [PORTS-1:0] p_eop;
  logic [    127:0] p_data          [PORTS];
  logic [    527:0] ctl_rid;
  logic [     32:0] txa_ctl_pending;
  logic [     32:0] bus_master_en = '1;
  logic [     32:0] ats_en = '1;
  logic [     32:0] ctl_flr_busy = '0;
  logic             txa_dma_done;
  logic             txa_dma_sent;
  logic             txa_atc_req_done;
  logic             txa_atc_req_sent;
  logic [      5:0] txa_atc_req_func;
  logic [      9:0] txa_atc_req_tag;

  cm_txa dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sop(tx_sop),
      .tx_eop(tx_eop),
      .tx_data(tx_data),
      .cred_ph_limit(lim_h_port[CT_P]),
      .cred_pd_limit(lim_d_port[CT_P]),
      .cred_nph_limit(lim_h_port[CT_NP]),
      .cred_npd_limit(lim_d_port[CT_NP]),
      .cred_cplh_limit(lim_h_port[CT_CPL]),
      .cred_cpld_limit(lim_d_port[CT_CPL]),
      .cred_ph_inf(inf_h_port[CT_P]),
      .cred_pd_inf(inf_d_port[CT_P]),
      .cred_nph_inf(inf_h_port[CT_NP]),
      .cred_npd_inf(inf_d_port[CT_NP]),
      .cred_cplh_inf(inf_h_port[CT_CPL]),
      .cred_cpld_inf(inf_d_port[CT_CPL]),
      .rxd_txa_valid(p_valid[RXD]),
      .txa_rxd_ready(p_ready[RXD]),
      .rxd_txa_sop(p_sop[RXD]),
      .rxd_txa_eop(p_eop[RXD]),
      .rxd_txa_data(p_data[RXD]),
      .hrt_txa_valid(p_valid[HRT]),
      .txa_hrt_ready(p_ready[HRT]),
      .hrt_txa_sop(p_sop[HRT]),
      .hrt_txa_eop(p_eop[HRT]),
      .hrt_txa_data(p_data[HRT]),
      .hrt_txa_exp_valid(p_valid[EXP]),
      .txa_hrt_exp_ready(p_ready[EXP]),
      .hrt_txa_exp_sop(p_sop[EXP]),
      .hrt_txa_exp_eop(p_eop[EXP]),
      .hrt_txa_exp_data(p_data[EXP]),
      .dma_txa_valid(p_valid[PST]),
      .txa_dma_ready(p_ready[PST]),
      .dma_txa_sop(p_sop[PST]),
      .dma_txa_eop(p_eop[PST]),
      .dma_txa_data(p_data[PST]),
      .msix_txa_valid(1'b0),
      .txa_msix_ready(),
      .msix_txa_sop(1'b0),
      .msix_txa_eop(1'b0),
      .msix_txa_data(128'd0),
      .atc_txa_inv_valid(1'b0),
      .txa_atc_inv_ready(),
      .atc_txa_inv_sop(1'b0),
      .atc_txa_inv_eop(1'b0),
      .atc_txa_inv_data(128'd0),
      .atc_txa_req_valid(p_valid[NPR]),
      .txa_atc_req_ready(p_ready[NPR]),
      .atc_txa_req_sop(p_sop[NPR]),
      .atc_txa_req_eop(p_eop[NPR]),
      .atc_txa_req_data(p_data[NPR]),
      .bus_master_en(bus_master_en),
      .ats_en(ats_en),
      .ctl_flr_busy(ctl_flr_busy),
      .ctl_rid(ctl_rid),
      .txa_ctl_pending(txa_ctl_pending),
      .txa_dma_done(txa_dma_done),
      .txa_dma_sent(txa_dma_sent),
      .txa_msix_done(),
      .txa_msix_sent(),
      .txa_atc_req_done(txa_atc_req_done),
      .txa_atc_req_sent(txa_atc_req_sent),
      .txa_atc_req_func(txa_atc_req_func),
      .txa_atc_req_tag(txa_atc_req_tag)
  );

  // TEST SETTINGS
  string         test;
  int            cycles_max;
  int            watchdog;
  int            ready_pct;
  int            rate_pct          [   PORTS];
  int            beat_pct;
  int            expired_pct;
  int            burst_gap;
  int            withdraw_pct;
  int            kill_gap;  // mean cycles between kill events, 0 for none
  int            kill_funcs;  // TLPs go to functions 0 to kill_funcs - 1
  int            flr_pct;  // register completions flagged as taken in FLR
  bit            with_resets;
  bit            stream;
  bit            tight;
  bit            wide;

  // STATE OF THE MODELS
  longint        cycle;
  bit            generating;
  bit            first_after_reset;
  int            serial;
  bit     [15:0] rid_table         [CM_NFUNC];

  txa_tlp        p_cur             [   PORTS];
  int            p_beat            [   PORTS];
  txa_tlp        queue_rxd         [       $];
  txa_tlp        queue_hrt         [       $];
  txa_tlp        queue_pst         [       $];
  txa_tlp        queue_npr         [       $];
  txa_tlp        queue_exp         [       $];

  int            posted_taken;
  int            posted_started;
  int            pending           [CM_NFUNC];
  int            pending_req       [CM_NFUNC];  // requests neither started nor dropped

  // Requests taken and not yet reported by the arbiter, oldest first. Every
  // posted TLP comes from the ring engine's port, so each of them counts as a
  // memory request that the arbiter withdraws for a killed function.
  txa_tlp        waiting_pst       [       $];
  txa_tlp        waiting_npr       [       $];
  bit    [32:0]  kill_q;  // bus mastering off or FLR, as the arbiter sees them

  // Controller credit model: limit = freed + window, freed some cycles after receipt.
  int            win_h             [   TYPES];
  int            win_d             [   TYPES];
  int            used_h            [   TYPES];
  int            used_d            [   TYPES];
  int            freed_h           [   TYPES];
  int            freed_d           [   TYPES];
  int            lim_h_hist        [   TYPES] [4];
  int            lim_d_hist        [   TYPES] [4];
  longint        release_at        [       $];
  int            release_type      [       $];
  int            release_d         [       $];

  txa_tlp        tx_cur;
  int            tx_beat;

  // Due tracking per port: the head TLP and the first expired completion.
  int            head_serial       [   PORTS];
  int            head_beats        [   PORTS];
  int            head_passed       [   PORTS];
  int            exp_serial        [   PORTS];
  int            exp_beats         [   PORTS];

  // RESULTS
  int            errors;
  int            n_tlp             [   PORTS];
  int            n_beats;
  int            n_expired;
  int            n_order_rxd;
  int            n_pending_checks;
  int            n_credit_checks;
  int            n_due_head;
  int            n_due_expired;
  int            n_resets;
  int            n_reset_checks;
  int            n_stream_cycles;
  int            n_withdrawn;
  int            n_killed;
  int            n_kill_checks;
  int            n_flr_cpl;
  int            max_passed;
  longint        last_tx_cycle;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int ctype(int port);
    case (port)
      PST: return CT_P;
      NPR: return CT_NP;
      default: return CT_CPL;
    endcase
  endfunction

  function automatic int qsize(int port);
    case (port)
      RXD: return queue_rxd.size();
      HRT: return queue_hrt.size();
      PST: return queue_pst.size();
      EXP: return queue_exp.size();
      default: return queue_npr.size();
    endcase
  endfunction

  function automatic txa_tlp qget(int port, int index);
    case (port)
      RXD: return queue_rxd[index];
      HRT: return queue_hrt[index];
      PST: return queue_pst[index];
      EXP: return queue_exp[index];
      default: return queue_npr[index];
    endcase
  endfunction

  function automatic void qpush(txa_tlp t);
    case (t.port)
      RXD: queue_rxd.push_back(t);
      HRT: queue_hrt.push_back(t);
      PST: queue_pst.push_back(t);
      EXP: queue_exp.push_back(t);
      default: queue_npr.push_back(t);
    endcase
  endfunction

  function automatic void qdelete(int port, int index);
    case (port)
      RXD: queue_rxd.delete(index);
      HRT: queue_hrt.delete(index);
      PST: queue_pst.delete(index);
      EXP: queue_exp.delete(index);
      default: queue_npr.delete(index);
    endcase
  endfunction

  function automatic int pick(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  // TLP GENERATION
  // Descriptors use the layouts of the TLP include file.
  function automatic txa_tlp make_tlp(int port);
    txa_tlp t = new();
    bit [127:0] desc = '0;
    bit [127:0] beat;
    int data_dw;
    t.port   = port;
    t.serial = serial++;
    t.func   = pick(0, (kill_funcs > 0 ? kill_funcs : CM_NFUNC) - 1);
    case (port)
      RXD, HRT, EXP: begin
        t.req_id = 16'($urandom);
        t.tag = 10'($urandom);
        t.tc = 3'($urandom);
        t.attr = 3'($urandom);
        t.lower_addr = 7'($urandom);
        t.byte_count = 12'($urandom);
        if (port == RXD) begin
          if (chance(flr_pct)) begin
            t.len = 0;
            t.status = CM_CPL_UR;
            t.in_flr = 1;
          end else if (chance(15) && !stream) begin
            t.len = 0;
            t.status = chance(50) ? CM_CPL_UR : CM_CPL_CA;
          end else begin
            t.len = pick(1, 2);
            t.status = CM_CPL_SC;
          end
        end else if (port == EXP) begin
          t.len = pick(2, 16);
          t.status = CM_CPL_SC;
          t.expired = 1;
        end else begin
          t.len = stream ? pick(1, 16) : pick(tight ? 1 : 0, 16);
          t.status = (t.len == 0) ? CM_CPL_UR : CM_CPL_SC;
          t.expired = chance(expired_pct);
        end
        desc[CM_CD_FUNC_LO+:6] = 6'(t.func);
        desc[CM_CD_RID_LO+:16] = t.req_id;
        desc[CM_CD_TAG_LO+:10] = t.tag;
        desc[CM_CD_TC_LO+:3] = t.tc;
        desc[CM_CD_ATTR_LO+:3] = t.attr;
        desc[CM_CD_STATUS_LO+:3] = t.status;
        desc[CM_CD_LA_LO+:7] = t.lower_addr;
        desc[CM_CD_BC_LO+:12] = t.byte_count;
        desc[CM_CD_LEN_LO+:5] = 5'(t.len);
        desc[CM_CD_EXPIRED] = t.expired;
        desc[CM_CD_FLR] = t.in_flr;
        data_dw = t.len;
      end
      PST: begin
        t.msg  = !stream && chance(12);
        t.tc   = 3'($urandom);
        t.attr = 3'($urandom);
        if (t.msg) begin
          t.len = 0;
          t.dest = 16'($urandom);
          t.cc = 3'($urandom);
          t.itag = $urandom;
          desc[CM_PD_DEST_LO+:16] = t.dest;
          desc[CM_PD_CC_LO+:3] = t.cc;
          desc[CM_PD_ITAG_LO+:32] = t.itag;
        end else begin
          t.len = pick(1, 16);
          t.at = 2'(pick(0, 2));
          t.fbe = 4'($urandom);
          t.lbe = (t.len == 1) ? 4'd0 : 4'($urandom);
          t.addr = {chance(50) ? $urandom : 32'd0, $urandom & 32'hFFFF_FFFC};
          desc[CM_PD_AT_LO+:2] = t.at;
          desc[CM_PD_LEN_LO+:10] = 10'(t.len);
          desc[CM_PD_FBE_LO+:4] = t.fbe;
          desc[CM_PD_LBE_LO+:4] = t.lbe;
          desc[CM_PD_ADDR_LO+:64] = t.addr;
        end
        desc[CM_PD_FUNC_LO+:6] = 6'(t.func);
        desc[CM_PD_KIND] = t.msg;
        desc[CM_PD_TC_LO+:3] = t.tc;
        desc[CM_PD_ATTR_LO+:3] = t.attr;
        data_dw = t.len;
      end
      default: begin
        t.tag = 10'($urandom);
        t.len = 2 * pick(1, 4);
        t.addr = {$urandom, $urandom & 32'hFFFF_F000};
        desc[CM_TD_FUNC_LO+:6] = 6'(t.func);
        desc[CM_TD_TAG_LO+:10] = t.tag;
        desc[CM_TD_LEN_LO+:10] = 10'(t.len);
        desc[CM_TD_ADDR_LO+:64] = t.addr;
        data_dw = 0;
      end
    endcase
    t.beats.push_back(desc);
    for (int dw = 0; dw < data_dw; dw += 4) begin
      beat = '0;
      for (int i = 0; i < 4; i++) begin
        if (dw + i < data_dw) begin
          beat[32*i+:32] = $urandom;
        end
      end
      t.beats.push_back(beat);
    end
    t.need_d = (data_dw + 3) / 4;
    return t;
  endfunction

  // HEADER CHECK
  // Fields are decoded at their Base Specification positions.
  function automatic string header_error(txa_tlp t, bit [127:0] h);
    bit [31:0] dw0 = h[31:0];
    bit [31:0] dw1 = h[63:32];
    bit [31:0] dw2 = h[95:64];
    bit [31:0] dw3 = h[127:96];
    bit [2:0] fmt = dw0[31:29];
    bit [4:0] typ = dw0[28:24];
    bit [2:0] attr = {dw0[18], dw0[13:12]};
    bit [9:0] length = dw0[9:0];
    bit [63:0] addr;
    bit [2:0] fmt_want;
    int rid = rid_table[t.func];
    if (dw0[17:14] != 4'd0) return "LN, TH, TD or EP set";
    if (t.port == RXD || t.port == HRT || t.port == EXP) begin
      fmt_want = (t.len != 0) ? 3'b010 : 3'b000;
      if (fmt != fmt_want || typ != 5'b01010) return "Cpl Fmt/Type";
      if ({dw0[23], dw0[19], dw2[15:8]} != t.tag) return "completion tag";
      if (dw0[22:20] != t.tc || attr != t.attr) return "completion TC or attributes";
      if (dw0[11:10] != 2'b00) return "completion AT";
      if (length != 10'(t.len)) return "completion Length";
      if (dw1[31:16] != rid) return "completer ID";
      if (dw1[15:13] != t.status || dw1[12] != 1'b0) return "completion status or BCM";
      if (dw1[11:0] != t.byte_count) return "byte count";
      if (dw2[31:16] != t.req_id) return "completion requester ID";
      if (dw2[7] != 1'b0 || dw2[6:0] != t.lower_addr) return "lower address";
      if (dw3 != 32'd0) return "DW3 of a 3-DW header";
    end else if (t.port == PST && t.msg) begin
      if (fmt != 3'b001 || typ != 5'b10010) return "Msg Fmt/Type";
      if (dw0[23] || dw0[19] || dw0[11:10] != 2'b00 || length != 10'd0) return "Msg DW0";
      if (dw0[22:20] != t.tc || attr != t.attr) return "Msg TC or attributes";
      if (dw1[31:16] != rid || dw1[15:8] != 8'd0) return "Msg requester ID or tag";
      if (dw1[7:0] != 8'h02) return "Msg code";
      if (dw2[31:16] != t.dest || dw2[15:3] != 13'd0 || dw2[2:0] != t.cc) return "Msg DW2";
      if (dw3 != t.itag) return "Msg ITag vector";
    end else if (t.port == PST) begin
      fmt_want = (t.addr[63:32] != 0) ? 3'b011 : 3'b010;
      if (fmt != fmt_want || typ != 5'b00000) return "MWr Fmt/Type";
      if (dw0[23] || dw0[19] || dw1[15:8] != 8'd0) return "MWr tag";
      if (dw0[22:20] != t.tc || attr != t.attr) return "MWr TC or attributes";
      if (dw0[11:10] != t.at) return "MWr AT";
      if (length != 10'(t.len)) return "MWr Length";
      if (dw1[31:16] != rid) return "MWr requester ID";
      if (dw1[7:4] != t.lbe || dw1[3:0] != t.fbe) return "MWr byte enables";
      addr = fmt[0] ? {dw2, dw3} : {32'd0, dw2};
      if (addr != t.addr) return "MWr address";
      if (!fmt[0] && dw3 != 32'd0) return "DW3 of a 3-DW header";
    end else begin
      if (fmt != 3'b001 || typ != 5'b00000) return "translation request Fmt/Type";
      if ({dw0[23], dw0[19], dw1[15:8]} != t.tag) return "translation request tag";
      if (dw0[22:20] != 3'd0 || attr != 3'd0) return "translation request TC or attributes";
      if (dw0[11:10] != 2'b01) return "translation request AT";
      if (length != 10'(t.len)) return "translation request Length";
      if (dw1[31:16] != rid) return "translation request requester ID";
      if (dw1[7:0] != 8'hFF) return "translation request byte enables";
      if ({dw2, dw3} != t.addr) return "translation request address";
    end
    return "";
  endfunction

  // CREDIT HELPERS
  function automatic int avail_h(int ty, int age);
    return (lim_h_hist[ty][age] - used_h[ty]) & 8'hFF;
  endfunction

  function automatic int avail_d(int ty, int age);
    return (lim_d_hist[ty][age] - used_d[ty]) & 12'hFFF;
  endfunction

  // The first `count` TLPs of a port are whole, old enough, in order and
  // covered with margin, so the arbiter must see them eligible.
  function automatic bit covered(int port, int count);
    int ty = ctype(port);
    int need_d = 0;
    txa_tlp t;
    for (int i = 0; i < count; i++) begin
      t = qget(port, i);
      if (!t.done || t.done_cycle > cycle - LATENCY) return 0;
      if (port == RXD && t.posted_upto > posted_started) return 0;
      need_d += t.need_d;
    end
    if (!inf_h_port[ty] && avail_h(ty, 3) < count + MARGIN_H) return 0;
    if (!inf_d_port[ty] && avail_d(ty, 3) < need_d + MARGIN_D) return 0;
    return 1;
  endfunction

  function automatic int first_expired(int port);
    for (int i = 0; i < qsize(port); i++) begin
      if (qget(port, i).expired) return i;
    end
    return -1;
  endfunction

  // RESET OF THE MODELS
  function automatic void clear_models();
    for (int p = 0; p < PORTS; p++) begin
      p_cur[p] = null;
      p_beat[p] = 0;
      head_serial[p] = -1;
      head_beats[p] = -1;
      head_passed[p] = 0;
      exp_serial[p] = -1;
      exp_beats[p] = -1;
    end
    queue_rxd.delete();
    queue_hrt.delete();
    queue_pst.delete();
    queue_npr.delete();
    queue_exp.delete();
    release_at.delete();
    release_type.delete();
    release_d.delete();
    posted_taken = 0;
    posted_started = 0;
    tx_cur = null;
    tx_beat = 0;
    waiting_pst.delete();
    waiting_npr.delete();
    kill_q = '1;
    for (int f = 0; f < CM_NFUNC; f++) begin
      pending[f] = 0;
      pending_req[f] = 0;
    end
    for (int ty = 0; ty < TYPES; ty++) begin
      if (stream) begin
        win_h[ty] = 32;
        win_d[ty] = 512;
      end else if (tight) begin
        win_h[ty] = pick(1, 3);
        win_d[ty] = pick(4, 8);
      end else if (wide) begin
        win_h[ty] = pick(8, 64);
        win_d[ty] = pick(32, 512);
      end else begin
        win_h[ty] = pick(1, 16);
        win_d[ty] = pick(4, 64);
      end
      used_h[ty]  = 0;
      used_d[ty]  = 0;
      freed_h[ty] = 0;
      freed_d[ty] = 0;
      for (int a = 0; a < 4; a++) begin
        lim_h_hist[ty][a] = win_h[ty];
        lim_d_hist[ty][a] = win_d[ty];
      end
      lim_h_port[ty] = 8'(win_h[ty]);
      lim_d_port[ty] = 12'(win_d[ty]);
      inf_h_port[ty] = stream || (!tight && !wide && chance(20));
      inf_d_port[ty] = stream || (!tight && !wide && chance(20));
    end
  endfunction

  // TX MONITOR
  task automatic tx_start(bit [127:0] h);
    txa_tlp t = null;
    int found = -1;
    int found_port = -1;
    string why = "";
    int ty;
    bit exempt;
    bit [7:0] fmt_type = h[31:24];

    // match the header to a TLP taken on a port
    if (fmt_type[4:0] == 5'b01010) begin
      if (queue_rxd.size() > 0) why = {"rxd head: ", header_error(queue_rxd[0], h)};
      foreach (CPL_PORTS[c]) begin
        for (int i = 0; i < qsize(CPL_PORTS[c]) && found < 0; i++) begin
          if (header_error(qget(CPL_PORTS[c], i), h) == "") begin
            found = i;
            found_port = CPL_PORTS[c];
          end
        end
      end
    end else if (fmt_type[4:0] == 5'b10010 || fmt_type[6]) begin
      found_port = PST;
      if (queue_pst.size() == 0) begin
        why = "no posted TLP waiting";
      end else begin
        why = header_error(queue_pst[0], h);
        if (why == "") found = 0;
      end
    end else begin
      for (int i = 0; i < queue_npr.size() && found < 0; i++) begin
        if (header_error(queue_npr[i], h) == "") begin
          found = i;
          found_port = NPR;
        end
      end
      if (found < 0 && queue_npr.size() > 0) why = header_error(queue_npr[0], h);
    end
    if (found < 0) begin
      fail($sformatf("TX header %h matches no TLP taken (%s)", h, why));
      return;
    end
    t = qget(found_port, found);
    if (!t.done) fail($sformatf("TLP %0d started on TX before its last beat was taken", t.serial));

    // credits never overrun
    ty = ctype(found_port);
    if (!inf_h_port[ty] && (((lim_h_hist[ty][0] - (used_h[ty] + 1)) & 8'hFF) > 128)) begin
      fail($sformatf("header credits overrun, type %0d", ty));
    end
    if (!inf_d_port[ty] && (((lim_d_hist[ty][0] - (used_d[ty] + t.need_d)) & 12'hFFF) > 2048)) begin
      fail($sformatf("data credits overrun, type %0d", ty));
    end
    n_credit_checks++;
    used_h[ty] = (used_h[ty] + 1) & 8'hFF;
    used_d[ty] = (used_d[ty] + t.need_d) & 12'hFFF;
    release_at.push_back(cycle + pick(0, stream ? 0 : 40));
    release_type.push_back(ty);
    release_d.push_back(t.need_d);

    // register completions after the posted TLPs taken before them
    if (found_port == RXD) begin
      if (posted_started < t.posted_before) begin
        fail($sformatf("register completion %0d passed a posted TLP taken before it", t.serial));
      end
      n_order_rxd++;
    end

    // expired completions first, and no port passed more than once per turn
    exempt = t.expired || (first_expired(found_port) >= 0);
    for (int p = 0; p < PORTS; p++) begin
      if (p != found_port && !exempt) begin
        if (exp_beats[p] >= DRAIN) begin
          fail($sformatf(
               "expired completion %0d passed by TLP %0d of port %0d",
               exp_serial[p],
               t.serial,
               found_port
               ));
        end
        if (head_beats[p] >= DRAIN) begin
          head_passed[p]++;
          if (head_passed[p] > max_passed) max_passed = head_passed[p];
          if (head_passed[p] > MAX_PASS) begin
            fail($sformatf(
                 "port %0d starved: TLP %0d passed %0d times", p, head_serial[p], head_passed[p]));
          end
        end
      end
    end

    if (found_port == PST) posted_started++;
    if (t.expired) n_expired++;
    qdelete(found_port, found);
    tx_cur  = t;
    tx_beat = 1;
  endtask

  // Completions of requests taken in FLR are never pending
  task automatic tx_end();
    if (tx_cur.in_flr) n_flr_cpl++;
    else pending[tx_cur.func]--;
    n_tlp[tx_cur.port]++;
    tx_cur = null;
  endtask

  // DUE TRACKING
  task automatic track_due(bit beat_sent);
    int first;
    txa_tlp t;
    for (int p = 0; p < PORTS; p++) begin
      if (qsize(p) == 0 || qget(p, 0).serial != head_serial[p]) begin
        head_serial[p] = (qsize(p) == 0) ? -1 : qget(p, 0).serial;
        head_beats[p]  = -1;
        head_passed[p] = 0;
      end
      if (head_serial[p] >= 0 && covered(p, 1)) begin
        if (head_beats[p] < 0) head_beats[p] = 0;
        else if (beat_sent) head_beats[p]++;
        if (head_beats[p] == DRAIN && beat_sent) n_due_head++;
      end else begin
        head_beats[p]  = -1;
        head_passed[p] = 0;
      end

      first = first_expired(p);
      t = (first >= 0) ? qget(p, first) : null;
      if (t == null || t.serial != exp_serial[p]) begin
        exp_serial[p] = (t == null) ? -1 : t.serial;
        exp_beats[p]  = -1;
      end
      if (t != null && covered(p, first + 1)) begin
        if (exp_beats[p] < 0) exp_beats[p] = 0;
        else if (beat_sent) exp_beats[p]++;
        if (exp_beats[p] == DRAIN && beat_sent) n_due_expired++;
      end else begin
        exp_beats[p] = -1;
      end
    end
  endtask

  // REPORTS FROM THE ARBITER
  function automatic void report(ref txa_tlp waiting[$], input bit sent, input string what);
    txa_tlp t;
    int port;
    n_kill_checks++;
    if (waiting.size() == 0) begin
      fail($sformatf("%s reported with none waiting", what));
      return;
    end
    t = waiting.pop_front();
    port = t.port;
    pending_req[t.func]--;
    if (sent == t.lost) begin
      fail($sformatf("%s %0d of function %0d reported %s", what, t.serial, t.func,
                     sent ? "sent after its function was killed" : "dropped though never killed"));
    end
    if (!t.lost) return;

    // dropped: it leaves the queue without reaching TX, and counts for the
    // register completions behind it as if it had started
    n_killed++;
    pending[t.func]--;
    for (int i = 0; i < qsize(port); i++) begin
      if (qget(port, i) == t) begin
        qdelete(port, i);
        break;
      end
    end
    if (port == PST) posted_started++;
  endfunction

  // Bus mastering, FLR or ATS enable of one function off for a while
  task automatic kill_event();
    int f = pick(0, kill_funcs - 1);
    int kind = pick(0, 2);
    fork
      begin
        automatic int hold = chance(30) ? 1 : pick(2, 60);
        case (kind)
          0: bus_master_en[f] <= 1'b0;
          1: ctl_flr_busy[f] <= 1'b1;
          default: ats_en[f] <= 1'b0;
        endcase
        repeat (hold) @(posedge clk);
        case (kind)
          0: bus_master_en[f] <= 1'b1;
          1: ctl_flr_busy[f] <= 1'b0;
          default: ats_en[f] <= 1'b1;
        endcase
      end
    join_none
  endtask

  // MAIN CYCLE
  bit [PORTS-1:0] taken;
  bit             tx_fire;
  bit             withdrew;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_models();
      bus_master_en <= '1;
      ats_en <= '1;
      ctl_flr_busy <= '0;
      p_valid <= '0;
      p_sop <= '0;
      p_eop <= '0;
      tx_ready <= 1'b0;
    end else begin
      cycle++;

      // REQUESTS STARTED OR DROPPED
      // The arbiter reports each request a cycle after it starts or is
      // dropped, and a request must go exactly when its function was never
      // killed from the cycle its first beat was taken to the cycle before.
      if (txa_dma_done) report(waiting_pst, txa_dma_sent, "posted");
      if (txa_atc_req_done) report(waiting_npr, txa_atc_req_sent, "translation request");

      // pending flags reflect every earlier cycle; requests of a killed
      // function that have not started are not counted
      for (int f = 0; f < CM_NFUNC; f++) begin
        automatic bit want = (pending[f] != pending_req[f]) || (pending_req[f] != 0 && !kill_q[f]);
        if (txa_ctl_pending[f] != want) begin
          fail($sformatf(
               "txa_ctl_pending[%0d] is %0b with %0d TLPs held, %0d of them requests waiting",
               f,
               txa_ctl_pending[f],
               pending[f],
               pending_req[f]
               ));
        end
      end
      n_pending_checks++;

      taken   = p_valid & p_ready;
      tx_fire = tx_valid && tx_ready;

      // TX
      if (tx_fire) begin
        n_beats++;
        last_tx_cycle = cycle;
        if (tx_cur == null) begin
          if (!tx_sop) fail("TX beat without sop outside a TLP");
          tx_start(tx_data);
          if (tx_cur != null && tx_eop != (tx_cur.beats.size() == 1)) fail("TX eop misplaced");
          if (tx_cur != null && tx_eop) tx_end();
        end else begin
          if (tx_sop) fail("TX sop inside a TLP");
          if (tx_data != tx_cur.beats[tx_beat]) begin
            fail($sformatf("payload beat %0d of TLP %0d differs", tx_beat, tx_cur.serial));
          end
          if (tx_eop != (tx_beat == tx_cur.beats.size() - 1)) fail("TX eop misplaced");
          tx_beat++;
          if (tx_eop) tx_end();
        end
      end

      // PRODUCER PORTS
      for (int p = 0; p < PORTS; p++) begin
        if (taken[p]) begin
          if (p_beat[p] == 0) begin
            p_cur[p].posted_before = posted_taken;
            p_cur[p].posted_upto   = posted_taken + ((taken[PST] && p_beat[PST] == 0) ? 1 : 0);
            qpush(p_cur[p]);
            if (!p_cur[p].in_flr) pending[p_cur[p].func]++;
            if (p == PST || p == NPR) begin
              pending_req[p_cur[p].func]++;
              if (p == PST) waiting_pst.push_back(p_cur[p]);
              else waiting_npr.push_back(p_cur[p]);
            end
          end
          p_beat[p]++;
          if (p_beat[p] == p_cur[p].beats.size()) begin
            p_cur[p].done = 1;
            p_cur[p].done_cycle = cycle;
            p_cur[p] = null;
            p_beat[p] = 0;
          end
        end
      end
      if (taken[PST] && p_sop[PST]) posted_taken++;

      // KILLS OF THIS CYCLE
      // Posted requests follow bus mastering and FLR, translation requests
      // ATS enable as well, which reaches the arbiter already registered.
      foreach (waiting_pst[i]) if (kill_q[waiting_pst[i].func]) waiting_pst[i].lost = 1;
      foreach (waiting_npr[i])
      if (kill_q[waiting_npr[i].func] || !ats_en[waiting_npr[i].func]) waiting_npr[i].lost = 1;
      kill_q = ~bus_master_en | ctl_flr_busy;
      if (kill_gap > 0 && generating && chance(100 / kill_gap + 1)) kill_event();

      // The ring engine may withdraw a posted first beat not yet taken. It
      // never appears, and the port is idle for a cycle.
      withdrew = withdraw_pct > 0 && p_valid[PST] && !taken[PST] && p_beat[PST] == 0 &&
          chance(withdraw_pct);
      if (withdrew) begin
        p_cur[PST] = null;
        p_valid[PST] <= 1'b0;
        p_sop[PST]   <= 1'bx;
        p_eop[PST]   <= 1'bx;
        p_data[PST]  <= 'x;
        n_withdrawn++;
      end

      for (int p = 0; p < PORTS; p++) begin
        if (p == PST && withdrew) continue;
        if (!(p_valid[p] && !taken[p])) begin
          if (p_cur[p] == null && (first_after_reset || (generating && burst_ok(
                  p
              ) && chance(
                  rate_pct[p]
              )))) begin
            p_cur[p] = make_tlp(p);
          end
          if (p_cur[p] != null && (first_after_reset || chance(beat_pct))) begin
            p_valid[p] <= 1'b1;
            p_sop[p]   <= (p_beat[p] == 0);
            p_eop[p]   <= (p_beat[p] == p_cur[p].beats.size() - 1);
            p_data[p]  <= p_cur[p].beats[p_beat[p]];
          end else begin
            p_valid[p] <= 1'b0;
            p_sop[p]   <= 1'bx;
            p_eop[p]   <= 1'bx;
            p_data[p]  <= 'x;
          end
        end
      end
      first_after_reset = 0;

      // CONTROLLER
      while (release_at.size() > 0 && release_at[0] <= cycle) begin
        freed_h[release_type[0]] += 1;
        freed_d[release_type[0]] += release_d[0];
        void'(release_at.pop_front());
        void'(release_type.pop_front());
        void'(release_d.pop_front());
      end
      for (int ty = 0; ty < TYPES; ty++) begin
        for (int a = 3; a > 0; a--) begin
          lim_h_hist[ty][a] = lim_h_hist[ty][a-1];
          lim_d_hist[ty][a] = lim_d_hist[ty][a-1];
        end
        lim_h_hist[ty][0] = (freed_h[ty] + win_h[ty]) & 8'hFF;
        lim_d_hist[ty][0] = (freed_d[ty] + win_d[ty]) & 12'hFFF;
        lim_h_port[ty] <= 8'(lim_h_hist[ty][0]);
        lim_d_port[ty] <= 12'(lim_d_hist[ty][0]);
      end
      tx_ready <= generating ? chance(ready_pct) : 1'b1;

      track_due(tx_fire);

      if (stream && generating && cycle > STREAM_WARMUP) begin
        n_stream_cycles++;
        if (!tx_valid) fail("TX idle while every port is saturated");
      end
    end
  end

  // NOTHING OFFERED OR TAKEN IN RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      n_reset_checks++;
      if (tx_valid) fail("tx_valid high in reset");
      if (p_ready != '0) fail("producer ready high in reset");
      if (txa_ctl_pending != '0) fail("pending flags set in reset");
    end
  end

  // In the expired test the tracker's bursts come every burst_gap cycles.
  function automatic bit burst_ok(int port);
    if (port != HRT || burst_gap == 0) return 1;
    return (cycle % burst_gap) < 40;
  endfunction

  // RESETS
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("CYCLES=%d", cycles_max)) cycles_max = 20000;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = cycles_max + 20000;

    ready_pct = 75;
    beat_pct = 85;
    expired_pct = 5;
    burst_gap = 0;
    rate_pct = '{30, 30, 30, 20, 3};
    case (test)
      "random": ;
      "reset":  with_resets = 1;
      "tight":  tight = 1;
      "expired": begin
        expired_pct = 90;
        burst_gap = 400;
        wide = 1;
        rate_pct = '{60, 100, 60, 40, 20};
        ready_pct = 60;
      end
      "withdraw": begin
        tight = 1;
        withdraw_pct = 20;
        rate_pct = '{30, 30, 60, 20, 3};
      end
      "kill": begin
        tight = 1;
        kill_gap = 40;
        kill_funcs = 4;
        rate_pct = '{30, 30, 60, 30, 3};
      end
      "flr_cpl": begin
        tight = 1;
        kill_gap = 40;
        kill_funcs = 4;
        flr_pct = 40;
        rate_pct = '{60, 30, 60, 30, 3};
      end
      "stream": begin
        stream = 1;
        ready_pct = 100;
        beat_pct = 100;
        expired_pct = 0;
        rate_pct = '{100, 100, 100, 100, 5};
      end
      default:  $fatal(1, "unknown test %s", test);
    endcase

    for (int f = 0; f < CM_NFUNC; f++) begin
      rid_table[f] = 16'($urandom);
      ctl_rid[16*f+:16] = rid_table[f];
    end
    p_valid  = '0;
    tx_ready = 1'b0;
    #0.2 rst_n = 1'b0;
    generating = 1;

    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    if (with_resets) begin
      while (cycle < cycles_max - 3000) begin
        repeat (pick(1200, 2500)) @(posedge clk);
        #0.3 rst_n = 1'b0;
        n_resets++;
        repeat (pick(1, 4)) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        first_after_reset = 1;
      end
    end

    while (cycle < cycles_max) @(posedge clk);
    generating = 0;
    while ((qsize(
        RXD
    ) + qsize(
        HRT
    ) + qsize(
        PST
    ) + qsize(
        NPR
    ) + qsize(
        EXP
    )) != 0 || tx_cur != null || p_valid != '0 || p_cur[0] != null || p_cur[1] != null ||
        p_cur[2] != null || p_cur[3] != null || p_cur[4] != null) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (txa_ctl_pending != '0) fail("pending flags left after the queues drained");

    $display("tb_txa %s: TLPs rxd %0d hrt %0d pst %0d npr %0d exp %0d, %0d beats", test,
             n_tlp[RXD], n_tlp[HRT], n_tlp[PST], n_tlp[NPR], n_tlp[EXP], n_beats);
    $display("tb_txa %s: %0d expired completions, %0d register completions ordered,", test,
             n_expired, n_order_rxd);
    $display("tb_txa %s: %0d credit checks, %0d pending checks, %0d heads due, %0d expired due,",
             test, n_credit_checks, n_pending_checks, n_due_head, n_due_expired);
    $display("tb_txa %s: most passes of a due head %0d, %0d resets, %0d cycles checked in reset",
             test, max_passed, n_resets, n_reset_checks);
    if (stream)
      $display("tb_txa %s: %0d saturated cycles all carried a beat", test, n_stream_cycles);
    if (withdraw_pct > 0) begin
      $display("tb_txa %s: %0d posted first beats withdrawn", test, n_withdrawn);
      if (n_withdrawn == 0) fail("no posted first beat was withdrawn");
    end
    if (kill_gap > 0) begin
      $display("tb_txa %s: %0d requests reported, %0d of them dropped", test, n_kill_checks,
               n_killed);
      if (n_killed == 0) fail("no request was dropped");
    end
    if (flr_pct > 0) begin
      $display("tb_txa %s: %0d completions of requests taken in FLR sent", test, n_flr_cpl);
      if (n_flr_cpl == 0) fail("no completion of a request taken in FLR was sent");
    end
    if (n_tlp[RXD] == 0 || n_tlp[HRT] == 0 || n_tlp[PST] == 0 || n_tlp[NPR] == 0 ||
        n_tlp[EXP] == 0) begin
      fail("a port sent nothing");
    end
    if (errors != 0) $fatal(1, "tb_txa %s: FAILED with %0d errors", test, errors);
    $display("tb_txa %s: PASSED", test);
    $finish;
  end

  // WATCHDOG
  initial begin
    #1;
    while (cycle < watchdog) @(posedge clk);
    $fatal(1, "tb_txa: watchdog after %0d cycles", watchdog);
  end

endmodule
