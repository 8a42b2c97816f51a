// Held-read tracker testbench with a pool model, a TX sink and RX-side read traffic.
`timescale 1ns / 1ps

module tb_hrt;

  localparam NF = 33;
  localparam DEADLINE = 1536;
  localparam BUDGET = 2000;
  localparam EXPIRE_SLACK = 40;  // deadline to descriptor with TX always ready
  localparam IMMEDIATE_SLACK = 60;

  localparam [15:0] ADDR_FN_READS = 16'h0014;
  localparam [15:0] ADDR_FN_BUSY = 16'h0018;
  localparam [15:0] ADDR_FN_HELD = 16'h001C;
  localparam [15:0] ADDR_HRT_CFG = 16'h4800;
  localparam [15:0] ADDR_HRT_BUSY = 16'h4900;
  localparam [15:0] ADDR_HRT_EXPIRED = 16'h4904;

  // Descriptor and payload header fields
  localparam CD_FUNC = 0;
  localparam CD_RID = 6;
  localparam CD_TAG = 22;
  localparam CD_TC = 32;
  localparam CD_ATTR = 35;
  localparam CD_STATUS = 38;
  localparam CD_LA = 41;
  localparam CD_BC = 48;
  localparam CD_LEN = 60;
  localparam CD_EXPIRED = 65;
  localparam EH_BUSY = 16;
  localparam EH_EXPIRED = 17;
  localparam EH_RESET = 18;
  localparam EH_KAT = 19;

  // CLOCK, RESET AND DUT
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  logic         rxd_hrt_valid = 1'b0;
  logic         hrt_rxd_ready;
  logic [  5:0] rxd_hrt_func = '0;
  logic [ 15:0] rxd_hrt_rid = '0;
  logic [  9:0] rxd_hrt_tag = '0;
  logic [  2:0] rxd_hrt_tc = '0;
  logic [  2:0] rxd_hrt_attr = '0;
  logic [  4:0] rxd_hrt_len = 5'd1;
  logic [  6:0] rxd_hrt_la = '0;
  logic [ 11:0] rxd_hrt_bc = '0;
  logic [ 11:0] rxd_hrt_arrival = '0;
  logic [ 11:0] rxd_time;

  logic         hrt_pool_req_valid;
  logic         pool_hrt_req_ready = 1'b0;
  logic [  5:0] hrt_pool_req_func;
  logic [  3:0] hrt_pool_req_words;
  logic         pool_hrt_gnt_valid = 1'b0;
  logic [  3:0] pool_hrt_gnt_words = '0;
  logic         pool_hrt_gnt_blocked = 1'b0;
  logic         pool_hrt_word_valid = 1'b0;
  logic [ 31:0] pool_hrt_word_data = '0;
  logic         pool_hrt_word_bad = 1'b0;
  logic [ 32:0] pool_hrt_nonempty = '0;
  logic [329:0] pool_hrt_level = '0;
  logic [ 32:0] hrt_pool_wait;
  logic         hrt_pool_act_valid;
  logic [  5:0] hrt_pool_act_func;

  logic         hrt_txa_valid;
  logic         txa_hrt_ready = 1'b0;
  logic         hrt_txa_sop;
  logic         hrt_txa_eop;
  logic [127:0] hrt_txa_data;
  logic         hrt_txa_exp_valid;
  logic         txa_hrt_exp_ready = 1'b0;
  logic         hrt_txa_exp_sop;
  logic         hrt_txa_exp_eop;
  logic [127:0] hrt_txa_exp_data;
  logic [ 32:0] hrt_pool_claim;

  logic [  7:0] sfe_src_state = 8'h55;
  logic         cnd_kat_ok = 1'b1;
  logic [ 32:0] ctl_flr_busy = '0;
  logic [ 32:0] hrt_flr_done;

  logic         rb_valid = 1'b0;
  logic         rb_write = 1'b0;
  logic [  5:0] rb_func = '0;
  logic [ 15:0] rb_addr = '0;
  logic [ 31:0] rb_wdata = '0;
  logic [  3:0] rb_be = '0;
  logic         hrt_rb_hit;
  logic [ 31:0] hrt_rb_rdata;

  assign rxd_time = cyc[11:0];

  cm_hrt dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxd_hrt_valid       (rxd_hrt_valid),
      .hrt_rxd_ready       (hrt_rxd_ready),
      .rxd_hrt_func        (rxd_hrt_func),
      .rxd_hrt_rid         (rxd_hrt_rid),
      .rxd_hrt_tag         (rxd_hrt_tag),
      .rxd_hrt_tc          (rxd_hrt_tc),
      .rxd_hrt_attr        (rxd_hrt_attr),
      .rxd_hrt_len         (rxd_hrt_len),
      .rxd_hrt_la          (rxd_hrt_la),
      .rxd_hrt_bc          (rxd_hrt_bc),
      .rxd_hrt_arrival     (rxd_hrt_arrival),
      .rxd_time            (rxd_time),
      .hrt_pool_req_valid  (hrt_pool_req_valid),
      .pool_hrt_req_ready  (pool_hrt_req_ready),
      .hrt_pool_req_func   (hrt_pool_req_func),
      .hrt_pool_req_words  (hrt_pool_req_words),
      .pool_hrt_gnt_valid  (pool_hrt_gnt_valid),
      .pool_hrt_gnt_words  (pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_word_valid (pool_hrt_word_valid),
      .pool_hrt_word_data  (pool_hrt_word_data),
      .pool_hrt_word_bad   (pool_hrt_word_bad),
      .pool_hrt_nonempty   (pool_hrt_nonempty),
      .pool_hrt_level      (pool_hrt_level),
      .hrt_pool_wait       (hrt_pool_wait),
      .hrt_pool_act_valid  (hrt_pool_act_valid),
      .hrt_pool_act_func   (hrt_pool_act_func),
      .hrt_txa_valid       (hrt_txa_valid),
      .txa_hrt_ready       (txa_hrt_ready),
      .hrt_txa_sop         (hrt_txa_sop),
      .hrt_txa_eop         (hrt_txa_eop),
      .hrt_txa_data        (hrt_txa_data),
      .hrt_txa_exp_valid   (hrt_txa_exp_valid),
      .txa_hrt_exp_ready   (txa_hrt_exp_ready),
      .hrt_txa_exp_sop     (hrt_txa_exp_sop),
      .hrt_txa_exp_eop     (hrt_txa_exp_eop),
      .hrt_txa_exp_data    (hrt_txa_exp_data),
      .hrt_pool_claim      (hrt_pool_claim),
      .sfe_src_state       (sfe_src_state),
      .cnd_kat_ok          (cnd_kat_ok),
      .ctl_flr_busy        (ctl_flr_busy),
      .hrt_flr_done        (hrt_flr_done),
      .rb_valid            (rb_valid),
      .rb_write            (rb_write),
      .rb_func             (rb_func),
      .rb_addr             (rb_addr),
      .rb_wdata            (rb_wdata),
      .rb_be               (rb_be),
      .hrt_rb_hit          (hrt_rb_hit),
      .hrt_rb_rdata        (hrt_rb_rdata)
  );

  // KNOBS
  string test_name;
  int tx_ready_pct = 100;
  int pool_ready_pct = 100;
  int word_pct = 100;
  int bad_pct = 0;
  int errors = 0;
  bit verbose = 0;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  // READS
  typedef struct {
    int     func;
    int     len;
    int     tag;
    int     rid;
    int     tc;
    int     attr;
    int     la;
    int     bc;
    longint arrival;
    int     delay;
  } read_t;

  read_t send_q[$];
  read_t pend[int];  // by tag, read taken by the tracker
  read_t cur;
  int next_tag = 0;
  int accepted = 0;
  int act_expect[NF];
  int act_seen[NF];

  // Directed expectations, by tag: -1 means any
  int want_busy[int];
  int want_expired[int];
  int want_reset[int];
  int want_words[int][$];
  longint done_at[int];
  longint arrival_of[int];

  function automatic read_t make_read(input int func, input int len);
    read_t r;
    r.func = func;
    r.len = len;
    r.tag = next_tag;
    next_tag = (next_tag + 1) % 1024;
    r.rid = $urandom_range(16'hFFFF);
    r.tc = $urandom_range(7);
    r.attr = $urandom_range(7);
    r.la = $urandom_range(127) & ~3;
    r.bc = len * 4;
    r.delay = $urandom_range(3);
    return r;
  endfunction

  function automatic int send(input int func, input int len);
    read_t r = make_read(func, len);
    send_q.push_back(r);
    return r.tag;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rxd_hrt_valid <= 1'b0;
    end else begin
      if (rxd_hrt_valid && hrt_rxd_ready) begin
        pend[cur.tag] = cur;
        arrival_of[cur.tag] = cur.arrival;
        accepted++;
        if (cur.len >= 2) act_expect[cur.func]++;
        rxd_hrt_valid <= 1'b0;
      end
      if ((!rxd_hrt_valid || hrt_rxd_ready) && send_q.size() > 0) begin
        cur = send_q.pop_front();
        cur.arrival = cyc - cur.delay;
        rxd_hrt_valid <= 1'b1;
        rxd_hrt_func <= cur.func[5:0];
        rxd_hrt_rid <= cur.rid[15:0];
        rxd_hrt_tag <= cur.tag[9:0];
        rxd_hrt_tc <= cur.tc[2:0];
        rxd_hrt_attr <= cur.attr[2:0];
        rxd_hrt_len <= cur.len[4:0];
        rxd_hrt_la <= cur.la[6:0];
        rxd_hrt_bc <= cur.bc[11:0];
        rxd_hrt_arrival <= 12'(cur.arrival);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && hrt_pool_act_valid) begin
      act_seen[hrt_pool_act_func]++;
    end
  end

  // POOL MODEL
  typedef struct {
    int     func;
    int     words;
    longint due;
  } grant_t;

  typedef struct {
    int data;
    bit bad;
    int grant;
  } word_t;

  int level[NF];
  int next_word[NF];
  grant_t grant_q[$];
  word_t word_q[$];
  int grants_made = 0;
  int grants_shown = 0;
  int good_lists[int][$];  // grant number -> good words
  int grant_of_word[int];  // first good word -> grant number
  int grant_used[int];

  function automatic void refill(input int f, input int n);
    level[f] += n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_hrt_req_ready  <= 1'b0;
      pool_hrt_gnt_valid  <= 1'b0;
      pool_hrt_word_valid <= 1'b0;
      pool_hrt_nonempty   <= '0;
      pool_hrt_level      <= '0;
    end else begin
      if (hrt_pool_req_valid && pool_hrt_req_ready) begin
        automatic grant_t g;
        automatic int f = hrt_pool_req_func;
        automatic int n = (hrt_pool_req_words < level[f]) ? hrt_pool_req_words : level[f];
        automatic longint last_due = grant_q.size() > 0 ? grant_q[$].due : cyc;
        automatic longint due = cyc + 1 + $urandom_range(3);
        level[f] -= n;
        g.func  = f;
        g.words = n;
        g.due   = (due > last_due) ? due : last_due;
        grant_q.push_back(g);
        good_lists[grants_made] = {};
        for (int i = 0; i < n; i++) begin
          automatic word_t w;
          w.data = (f << 24) | next_word[f];
          next_word[f]++;
          w.bad   = ($urandom_range(99) < bad_pct);
          w.grant = grants_made;
          word_q.push_back(w);
          if (!w.bad) begin
            if (good_lists[grants_made].size() == 0) grant_of_word[w.data] = grants_made;
            good_lists[grants_made].push_back(w.data);
          end
        end
        grants_made++;
      end

      pool_hrt_gnt_valid <= 1'b0;
      if (grant_q.size() > 0 && grant_q[0].due <= cyc) begin
        automatic grant_t g = grant_q.pop_front();
        pool_hrt_gnt_valid <= 1'b1;
        pool_hrt_gnt_words <= g.words[3:0];
        grants_shown++;
      end

      pool_hrt_word_valid <= 1'b0;
      if (word_q.size() > 0 && word_q[0].grant < grants_shown && $urandom_range(
              99
          ) < word_pct) begin
        automatic word_t w = word_q.pop_front();
        pool_hrt_word_valid <= 1'b1;
        pool_hrt_word_data  <= w.bad ? 32'hDEAD_BEEF : w.data;
        pool_hrt_word_bad   <= w.bad;
      end

      pool_hrt_req_ready <= ($urandom_range(99) < pool_ready_pct);
      for (int f = 0; f < NF; f++) begin
        pool_hrt_nonempty[f] <= (level[f] > 0);
        pool_hrt_level[f*10+:10] <= 10'(level[f]);
      end
    end
  end

  // HEALTH HISTORY
  logic [8:0] health_hist[longint];

  always @(posedge clk) health_hist[cyc] = {cnd_kat_ok, sfe_src_state};

  // TX SINK
  int n_cpl = 0;
  int n_busy = 0;
  int n_expired = 0;
  int n_reset = 0;
  int n_words = 0;
  int n_matched = 0;
  int max_latency = 0;
  int reads_of[NF];
  int busy_of[NF];
  int total_busy = 0;
  int total_expired = 0;

  logic [127:0] desc_of[2];
  logic [31:0] dws_of[2][$];
  longint sop_of[2];
  bit in_packet[2];
  int n_lane = 0;

  // Lane 0 is the main completion port and lane 1 the expired-read lane.
  always @(posedge clk) begin
    logic         valid[2];
    logic         sop  [2];
    logic         eop  [2];
    logic [127:0] data [2];
    valid = '{hrt_txa_valid && txa_hrt_ready, hrt_txa_exp_valid && txa_hrt_exp_ready};
    sop   = '{hrt_txa_sop, hrt_txa_exp_sop};
    eop   = '{hrt_txa_eop, hrt_txa_exp_eop};
    data  = '{hrt_txa_data, hrt_txa_exp_data};
    if (!rst_n) begin
      txa_hrt_ready <= 1'b0;
      txa_hrt_exp_ready <= 1'b0;
      in_packet = '{0, 0};
      // Flops take their reset on the first edge, so cycle 0 is not judged.
      if (cyc > 0 && (hrt_txa_valid || hrt_txa_exp_valid)) fail("TX valid during reset");
      if (cyc > 0 && hrt_pool_req_valid) fail("pool request during reset");
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (valid[lane]) begin
          if (sop[lane]) begin
            if (in_packet[lane]) fail("sop inside a packet");
            in_packet[lane] = 1;
            desc_of[lane] = data[lane];
            sop_of[lane] = cyc;
            dws_of[lane] = {};
            if (eop[lane]) fail("descriptor with eop");
          end else begin
            if (!in_packet[lane]) fail("payload beat outside a packet");
            for (int i = 0; i < 4; i++) dws_of[lane].push_back(data[lane][32*i+:32]);
            if (eop[lane]) begin
              if (verbose)
                $display(
                    "[%0d] lane %0d cpl desc %h payload %p", cyc, lane, desc_of[lane], dws_of[lane]
                );
              in_packet[lane] = 0;
              desc = desc_of[lane];
              dws = dws_of[lane];
              sop_at = sop_of[lane];
              if (lane == 1) begin
                n_lane++;
                if (!desc[CD_EXPIRED] || dws[0][7:0] != 0)
                  fail($sformatf(
                       "expired lane sent tag %0d with header %h", desc[CD_TAG+:10], dws[0]));
              end
              check_completion();
            end
          end
        end
      end
      txa_hrt_ready <= ($urandom_range(99) < tx_ready_pct);
      txa_hrt_exp_ready <= ($urandom_range(99) < tx_ready_pct);
    end
  end

  logic [127:0] desc;
  logic [31:0] dws[$];
  longint sop_at;

  function automatic bit health_seen(input longint from, input longint upto, input logic [8:0] v);
    for (longint t = from; t <= upto; t++) begin
      if (health_hist.exists(t) && health_hist[t] == v) return 1;
    end
    return 0;
  endfunction

  function automatic void check_completion();
    int tag = int'(desc[CD_TAG+:10]);
    read_t r;
    int len, count, latency;
    logic [31:0] hdr;
    bit busy, expired, reset;

    if (!pend.exists(tag)) begin
      fail($sformatf("completion for tag %0d that is not outstanding", tag));
      return;
    end
    r = pend[tag];
    pend.delete(tag);
    done_at[tag] = sop_at;
    n_cpl++;

    if (desc[CD_FUNC+:6] != r.func)
      fail($sformatf("tag %0d: function %0d, want %0d", tag, desc[CD_FUNC+:6], r.func));
    if (desc[CD_RID+:16] != r.rid) fail($sformatf("tag %0d: requester ID wrong", tag));
    if (desc[CD_TC+:3] != r.tc || desc[CD_ATTR+:3] != r.attr)
      fail($sformatf("tag %0d: TC or attributes wrong", tag));
    if (desc[CD_STATUS+:3] != 3'b000) fail($sformatf("tag %0d: status not SC", tag));
    if (desc[CD_LA+:7] != r.la || desc[CD_BC+:12] != r.bc)
      fail($sformatf("tag %0d: lower address or byte count wrong", tag));
    len = desc[CD_LEN+:5];
    if (len != r.len) fail($sformatf("tag %0d: length %0d, want %0d", tag, len, r.len));
    if (dws.size() != 4 * ((r.len + 3) / 4))
      fail($sformatf("tag %0d: %0d payload DW for length %0d", tag, dws.size(), r.len));
    if (desc[127:66] != 0) fail($sformatf("tag %0d: reserved descriptor bits set", tag));

    hdr = dws[0];
    count = hdr[7:0] / 4;
    busy = hdr[EH_BUSY];
    expired = hdr[EH_EXPIRED];
    reset = hdr[EH_RESET];
    if (hdr[1:0] != 0 || count > r.len - 1)
      fail($sformatf("tag %0d: valid bytes %0d for length %0d", tag, hdr[7:0], r.len));
    if (hdr[31:20] != 0) fail($sformatf("tag %0d: reserved header bits set", tag));
    if (desc[CD_EXPIRED] != expired)
      fail($sformatf("tag %0d: descriptor and header disagree on expiry", tag));
    if (!health_seen(r.arrival, sop_at, {hdr[EH_KAT], hdr[15:8]}))
      fail($sformatf("tag %0d: health fields %h not seen while it was open", tag, hdr));
    for (int i = 1 + count; i < dws.size(); i++) begin
      if (dws[i] != 0) fail($sformatf("tag %0d: DW %0d not zero", tag, i));
    end
    if ((busy || reset || r.len == 1) && count != 0)
      fail($sformatf("tag %0d: busy, reset or header-only answer carries words", tag));
    if (busy && (expired || reset)) fail($sformatf("tag %0d: busy with expired or reset", tag));
    if (r.len == 1 && (busy || expired || reset))
      fail($sformatf("tag %0d: header-only read flagged", tag));

    latency = int'(sop_at - r.arrival);
    if (latency > max_latency) max_latency = latency;
    if (latency > BUDGET)
      fail($sformatf("tag %0d: descriptor left %0d cycles after arrival", tag, latency));
    if (expired && latency < DEADLINE)
      fail($sformatf("tag %0d: expired after only %0d cycles", tag, latency));

    // words must be exactly the good words of one grant of this function
    if (count > 0) begin
      int g;
      if (!grant_of_word.exists(int'(dws[1]))) begin
        fail($sformatf("tag %0d: first word %h was never granted", tag, dws[1]));
      end else begin
        g = grant_of_word[int'(dws[1])];
        if (grant_used.exists(g)) fail($sformatf("tag %0d: grant %0d delivered twice", tag, g));
        grant_used[g] = 1;
        if (good_lists[g].size() != count)
          fail($sformatf("tag %0d: %0d words, grant had %0d good", tag, count, good_lists[g].size()
               ));
        for (int i = 0; i < count && i < good_lists[g].size(); i++) begin
          if (dws[1+i] != good_lists[g][i])
            fail($sformatf("tag %0d: word %0d is %h, want %h", tag, i, dws[1+i], good_lists[g][i]));
        end
        if ((dws[1] >> 24) != r.func)
          fail($sformatf("tag %0d: words from another function's pool", tag));
        n_matched++;
      end
    end

    if (want_busy.exists(tag) && want_busy[tag] != busy)
      fail($sformatf("tag %0d: busy %0d, want %0d", tag, busy, want_busy[tag]));
    if (want_expired.exists(tag) && want_expired[tag] != expired)
      fail($sformatf("tag %0d: expired %0d, want %0d", tag, expired, want_expired[tag]));
    if (want_reset.exists(tag) && want_reset[tag] != reset)
      fail($sformatf("tag %0d: reset %0d, want %0d", tag, reset, want_reset[tag]));
    if (want_words.exists(tag)) begin
      if (want_words[tag].size() != count)
        fail($sformatf("tag %0d: %0d words, want %0d", tag, count, want_words[tag].size()));
      for (int i = 0; i < count && i < want_words[tag].size(); i++) begin
        if (dws[1+i] != want_words[tag][i])
          fail($sformatf("tag %0d: word %0d is %h, want %h", tag, i, dws[1+i], want_words[tag][i]));
      end
    end

    n_words += count;
    n_busy += busy;
    n_expired += expired;
    n_reset += reset;
    if (!ctl_flr_busy[r.func]) begin
      reads_of[r.func]++;
      busy_of[r.func] += busy;
    end
    if (!ctl_flr_busy[0]) begin
      total_busy += busy;
      total_expired += expired;
    end
  endfunction

  // REGISTER BUS
  task automatic rb_access(input bit write, input int f, input logic [15:0] addr,
                           input logic [31:0] wdata, input logic [3:0] be, output logic hit,
                           output logic [31:0] rdata);
    rb_valid <= 1'b1;
    rb_write <= write;
    rb_func  <= f[5:0];
    rb_addr  <= addr;
    rb_wdata <= wdata;
    rb_be    <= be;
    @(posedge clk);
    rb_valid <= 1'b0;
    @(posedge clk);
    hit   = hrt_rb_hit;
    rdata = hrt_rb_rdata;
  endtask

  task automatic reg_expect(input int f, input logic [15:0] addr, input logic [31:0] want);
    logic hit;
    logic [31:0] data;
    rb_access(0, f, addr, 0, 4'h0, hit, data);
    if (!hit) fail($sformatf("register %h of function %0d not claimed", addr, f));
    else if (data !== want)
      fail($sformatf("register %h of function %0d reads %h, want %h", addr, f, data, want));
  endtask

  task automatic reg_write(input int f, input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] be);
    logic hit;
    logic [31:0] data;
    rb_access(1, f, addr, wdata, be, hit, data);
    if (!hit) fail($sformatf("write to register %h of function %0d not claimed", addr, f));
    if (data !== 0) fail("write answered with data");
  endtask

  task automatic reg_unclaimed(input int f, input logic [15:0] addr);
    logic hit;
    logic [31:0] data;
    rb_access(0, f, addr, 0, 4'h0, hit, data);
    if (hit || data !== 0) fail($sformatf("register %h of function %0d claimed", addr, f));
  endtask

  task automatic check_counters();
    repeat (8) @(posedge clk);
    for (int f = 0; f < NF; f++) begin
      reg_expect(f, ADDR_FN_READS, reads_of[f]);
      reg_expect(f, ADDR_FN_BUSY, busy_of[f]);
      reg_expect(f, ADDR_FN_HELD, 0);
    end
    reg_expect(0, ADDR_HRT_BUSY, total_busy);
    reg_expect(0, ADDR_HRT_EXPIRED, total_expired);
    for (int f = 0; f < NF; f++) begin
      if (act_seen[f] != act_expect[f])
        fail($sformatf("function %0d: %0d activity marks, want %0d", f, act_seen[f], act_expect[f]
             ));
    end
  endtask

  // HELPERS
  task automatic wait_sent();
    while (send_q.size() > 0 || rxd_hrt_valid) @(posedge clk);
  endtask

  task automatic drain(input int limit);
    int n = 0;
    wait_sent();
    while (pend.size() > 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (pend.size() > 0) fail($sformatf("%0d reads never completed", pend.size()));
    repeat (20) @(posedge clk);
  endtask

  function automatic void forget_all();
    send_q = {};
    pend.delete();
    grant_q = {};
    word_q = {};
    grants_shown = grants_made;
    for (int f = 0; f < NF; f++) begin
      level[f] = 0;
      reads_of[f] = 0;
      busy_of[f] = 0;
      act_expect[f] = 0;
      act_seen[f] = 0;
    end
    total_busy = 0;
    total_expired = 0;
  endfunction

  task automatic random_traffic(input int cycles, input int funcs);
    for (int t = 0; t < cycles; t++) begin
      @(posedge clk);
      if (send_q.size() < 4 && $urandom_range(99) < 20) begin
        void'(send($urandom_range(funcs - 1), $urandom_range(1, 16)));
      end
      if ($urandom_range(99) < 10) refill($urandom_range(funcs - 1), 8);
      if ($urandom_range(999) == 0) sfe_src_state <= $urandom;
      if ($urandom_range(1999) == 0) cnd_kat_ok <= ~cnd_kat_ok;
    end
  endtask

  // TESTS
  task automatic test_random();
    tx_ready_pct = 70;
    pool_ready_pct = 70;
    word_pct = 80;
    bad_pct = 5;
    reg_write(0, ADDR_HRT_CFG + 4 * 3, 8, 4'h1);
    reg_write(0, ADDR_HRT_CFG + 4 * 5, 1, 4'h1);
    random_traffic(20000, 8);
    drain(3000);
    check_counters();
  endtask

  // Four reads wait on one empty pool and must take the refill words in arrival order.
  task automatic test_order();
    int tags[4];
    int early[2];
    longint second_refill;
    reg_write(0, ADDR_HRT_CFG + 4 * 3, 8, 4'h1);
    reg_expect(0, ADDR_HRT_CFG + 4 * 3, 8);

    // Two reads of function 10 take the low entries and leave again once the
    // oldest read of function 3 is held, so its later reads sit below it.
    early[0] = send(10, 2);
    early[1] = send(10, 2);
    tags[0]  = send(3, 4);
    wait_sent();
    repeat (10) @(posedge clk);
    refill(10, 2);
    while (done_at.exists(early[0]) == 0 || done_at.exists(early[1]) == 0) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      if (i > 0) tags[i] = send(3, 4);
      want_busy[tags[i]] = 0;
      want_expired[tags[i]] = 0;
    end
    wait_sent();
    repeat (10) @(posedge clk);
    reg_expect(3, ADDR_FN_HELD, 4);
    if (hrt_pool_wait[3] !== 1'b1) fail("hrt_pool_wait[3] low with reads waiting");
    for (int i = 0; i < 3; i++) want_words[tags[0]].push_back((3 << 24) | i);
    for (int i = 3; i < 6; i++) want_words[tags[1]].push_back((3 << 24) | i);
    for (int i = 6; i < 8; i++) want_words[tags[2]].push_back((3 << 24) | i);
    for (int i = 8; i < 11; i++) want_words[tags[3]].push_back((3 << 24) | i);
    refill(3, 8);
    repeat (300) @(posedge clk);
    if (!done_at.exists(tags[2])) fail("third read not served by the first refill");
    if (done_at.exists(tags[3])) fail("fourth read served from an empty pool");
    reg_expect(3, ADDR_FN_HELD, 1);
    second_refill = cyc;
    refill(3, 8);
    drain(500);
    if (done_at.exists(tags[3]) && done_at[tags[3]] < second_refill)
      fail("fourth read left before the second refill");
    check_counters();
  endtask

  // Held reads on empty pools complete at their deadline.
  task automatic test_deadline();
    int tags[$];
    for (int i = 0; i < 12; i++) begin
      int t = send(i % 6, $urandom_range(2, 16));
      want_expired[t] = 1;
      want_busy[t] = 0;
      want_words[t] = {};
      tags.push_back(t);
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    drain(2500);
    foreach (tags[i]) begin
      if (done_at.exists(tags[i])) begin
        longint late = done_at[tags[i]] - arrival_of[tags[i]] - DEADLINE;
        if (late > EXPIRE_SLACK)
          fail($sformatf("tag %0d: %0d cycles past the deadline", tags[i], late));
      end
    end
    tx_ready_pct = 60;
    for (int i = 0; i < 6; i++) begin
      int t = send(10 + i, 16);
      want_expired[t] = 1;
    end
    drain(2500);
    check_counters();
  endtask

  // 32 reads on 32 empty pools expire together with TX backpressure.
  task automatic test_burst();
    tx_ready_pct = 50;
    for (int f = 1; f <= 32; f++) begin
      int t = send(f, 16);
      want_expired[t] = 1;
      want_busy[t] = 0;
    end
    drain(2500);
    $display("burst: last descriptor %0d cycles after arrival", max_latency);
    check_counters();
  endtask

  // Busy answers beyond a function's limit and beyond 32 entries, and the registers.
  task automatic test_busy();
    int t;
    for (int f = 0; f < NF; f++) reg_expect(0, ADDR_HRT_CFG + 4 * f, 2);
    reg_write(0, ADDR_HRT_BUSY, 5, 4'hF);
    reg_expect(0, ADDR_HRT_BUSY, 0);
    reg_expect(0, ADDR_HRT_EXPIRED, 0);
    reg_write(0, ADDR_HRT_CFG + 4 * 9, 0, 4'h1);
    reg_expect(0, ADDR_HRT_CFG + 4 * 9, 1);
    reg_write(0, ADDR_HRT_CFG + 4 * 9, 15, 4'h1);
    reg_expect(0, ADDR_HRT_CFG + 4 * 9, 8);
    reg_write(0, ADDR_HRT_CFG + 4 * 9, 5, 4'h0);
    reg_expect(0, ADDR_HRT_CFG + 4 * 9, 8);
    reg_write(0, ADDR_HRT_CFG + 4 * 9, 32'hFFFF_FFF3, 4'hF);
    reg_expect(0, ADDR_HRT_CFG + 4 * 9, 3);
    reg_unclaimed(0, 16'h0010);
    reg_unclaimed(1, ADDR_HRT_CFG);
    reg_unclaimed(0, 16'h4888);

    // function 1 at the default limit of 2
    for (int i = 0; i < 3; i++) begin
      t = send(1, 2);
      want_busy[t] = (i == 2);
    end
    wait_sent();
    repeat (40) @(posedge clk);
    if (!done_at.exists(t)) fail("read beyond the limit not answered at once");
    reg_expect(1, ADDR_FN_HELD, 2);

    // fill every entry: 2 + 8 + 8 + 8 + 6
    for (int f = 2; f <= 5; f++) reg_write(0, ADDR_HRT_CFG + 4 * f, 8, 4'h1);
    for (int f = 2; f <= 5; f++) begin
      for (int i = 0; i < ((f == 5) ? 6 : 8); i++) begin
        t = send(f, $urandom_range(2, 16));
        want_busy[t] = 0;
        want_expired[t] = 1;
      end
    end
    wait_sent();
    repeat (20) @(posedge clk);
    reg_expect(5, ADDR_FN_HELD, 6);
    t = send(5, 8);
    want_busy[t] = 1;
    t = send(6, 1);
    want_busy[t] = 0;
    want_expired[t] = 0;
    wait_sent();
    repeat (IMMEDIATE_SLACK) @(posedge clk);
    if (pend.size() != 32) fail($sformatf("%0d reads open, want the 32 held ones", pend.size()));
    drain(2500);
    check_counters();
  endtask

  // FLR completes the function's held reads at once with the reset flag.
  task automatic test_flr();
    int keep[$];
    int t;
    for (int i = 0; i < 2; i++) begin
      t = send(7, 6);
      want_reset[t] = 1;
      want_expired[t] = 0;
      t = send(8, 6);
      want_reset[t] = 0;
      want_expired[t] = 1;
      keep.push_back(t);
    end
    wait_sent();
    repeat (200) @(posedge clk);
    if (hrt_flr_done[7] !== 1'b0) fail("hrt_flr_done[7] high with reads held");
    if (hrt_flr_done[9] !== 1'b1) fail("hrt_flr_done[9] low with nothing held");
    ctl_flr_busy[7] <= 1'b1;
    repeat (IMMEDIATE_SLACK) @(posedge clk);
    if (hrt_flr_done[7] !== 1'b1) fail("hrt_flr_done[7] not raised after the reset completions");
    if (hrt_flr_done[8] !== 1'b0) fail("hrt_flr_done[8] high with reads held");
    reg_expect(7, ADDR_FN_READS, 0);
    t = send(7, 4);
    want_reset[t] = 1;
    wait_sent();
    repeat (IMMEDIATE_SLACK) @(posedge clk);
    if (done_at.exists(t) == 0) fail("read during FLR not answered at once");
    ctl_flr_busy[7] <= 1'b0;
    drain(2500);
    check_counters();
  endtask

  // rst_n alone in mid-traffic, then an access in the first cycle after it ends.
  task automatic test_reset();
    int t;
    tx_ready_pct = 70;
    pool_ready_pct = 80;
    bad_pct = 3;
    reg_write(0, ADDR_HRT_CFG + 4 * 3, 6, 4'h1);
    random_traffic(3000 + $urandom_range(500), 8);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    forget_all();

    // The read and the register access are presented as reset ends and
    // taken on the first clock edge after it.
    @(negedge clk);
    cur = make_read(2, 1);
    cur.arrival = cyc;
    want_busy[cur.tag] = 0;
    rxd_hrt_valid = 1'b1;
    rxd_hrt_func = 6'd2;
    rxd_hrt_rid = cur.rid[15:0];
    rxd_hrt_tag = cur.tag[9:0];
    rxd_hrt_tc = cur.tc[2:0];
    rxd_hrt_attr = cur.attr[2:0];
    rxd_hrt_len = 5'd1;
    rxd_hrt_la = cur.la[6:0];
    rxd_hrt_bc = cur.bc[11:0];
    rxd_hrt_arrival = 12'(cur.arrival);
    rb_valid = 1'b1;
    rb_write = 1'b0;
    rb_func = 6'd0;
    rb_addr = ADDR_HRT_CFG + 4 * 3;
    rst_n = 1'b1;
    @(posedge clk);
    if (!hrt_rxd_ready) fail("read not taken in the first cycle after reset");
    rb_valid <= 1'b0;
    @(posedge clk);
    if (!hrt_rb_hit || hrt_rb_rdata !== 32'd2)
      fail($sformatf("HRT_CFG[3] reads %h after reset", hrt_rb_rdata));
    reg_expect(4, ADDR_FN_READS, 0);
    t = send(4, 3);
    want_expired[t] = 0;
    repeat (30) @(posedge clk);
    refill(4, 8);
    random_traffic(3000, 8);
    drain(3000);
    check_counters();
  endtask

  // MAIN
  longint watchdog = 400000;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    verbose = $test$plusargs("VERBOSE");
    for (int f = 0; f < NF; f++) begin
      level[f] = 0;
      next_word[f] = 0;
      act_expect[f] = 0;
      act_seen[f] = 0;
      reads_of[f] = 0;
      busy_of[f] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "random": test_random();
      "order": test_order();
      "deadline": test_deadline();
      "burst": test_burst();
      "busy": test_busy();
      "flr": test_flr();
      "reset": test_reset();
      default: fail({"unknown test ", test_name});
    endcase
    $display(
        "tb_hrt %s: %0d reads, %0d completions (%0d busy, %0d expired, %0d on the expired lane, %0d reset), %0d words, %0d grants matched, longest %0d cycles",
        test_name, accepted, n_cpl, n_busy, n_expired, n_lane, n_reset, n_words, n_matched,
        max_latency);
    if (errors > 0) $fatal(1, "tb_hrt %s: %0d errors", test_name, errors);
    if (n_cpl == 0) $fatal(1, "tb_hrt %s: no completion checked", test_name);
    $display("tb_hrt %s: PASS", test_name);
    $finish;
  end

  initial begin
    #1;
    while (cyc < watchdog) @(posedge clk);
    $fatal(1, "tb_hrt: watchdog at cycle %0d", cyc);
  end

endmodule
