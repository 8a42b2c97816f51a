// Conditioner testbench playing the source front end and the pool manager.
`timescale 1ns / 1ps

module tb_cnd;

  localparam MAX_WIN = 1024;
  localparam SOURCES = 4;
  localparam SLOTS = 4;
  localparam NONE = -1;

  // A block 1 taken sooner than this after its block 0 means block 0 had not finished.
  localparam MIN_BLOCK0_CYCLES = 128;

  // The padding compression ends 264 cycles after block 1 is taken, so flags set
  // from 140 to 255 cycles after that take land inside the last compression.
  localparam LAST_COMP_FROM = 140;
  localparam LAST_COMP_UNTIL = 255;

  // Block 1 counts as eligible here once block 0 is surely done, and an older head
  // must stay eligible this long before passing it over is an error (pick lag).
  localparam BLOCK0_DONE_CYCLES = 140;
  localparam ORDER_MARGIN = 4;

  localparam [15:0] ADDR_CND_CTRL = 16'h4500;
  localparam [15:0] ADDR_CND_STATUS = 16'h4504;
  localparam [15:0] ADDR_CND_DIGESTS = 16'h4508;
  localparam [15:0] ADDR_CND_QDROPS = 16'h450C;

  localparam [3:0] STATUS_BUSY = 4'b0001;
  localparam [3:0] STATUS_PASS = 4'b0010;
  localparam [3:0] STATUS_FAIL = 4'b0100;
  localparam [3:0] STATUS_ENABLED = 4'b1000;

  localparam QM_NONE = 0;
  localparam QM_BEFORE_B0 = 1;
  localparam QM_AFTER_B0 = 2;
  localparam QM_LAST_COMP = 3;
  localparam QM_AFTER_LEFT = 4;

  // CLOCK AND DUT
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;

  logic          rb_valid = 1'b0;
  logic          rb_write = 1'b0;
  logic [   5:0] rb_func = 6'd0;
  logic [  15:0] rb_addr = 16'h0;
  logic [  31:0] rb_wdata = 32'h0;
  logic [   3:0] rb_be = 4'h0;
  logic          cnd_rb_hit;
  logic [  31:0] cnd_rb_rdata;

  logic [   3:0] sfe_cnd_blk_valid = 4'b0;
  logic [   3:0] sfe_cnd_blk_last = 4'b0;
  logic [   7:0] sfe_cnd_blk_slot = 8'h0;
  logic [  31:0] sfe_cnd_blk_seq = 32'h0;
  logic [2047:0] sfe_cnd_blk_data = '0;
  logic [   3:0] cnd_sfe_blk_take;
  logic [  15:0] sfe_cnd_quar = 16'h0;
  logic          cnd_sfe_rel_valid;
  logic [   1:0] cnd_sfe_rel_src;
  logic [   1:0] cnd_sfe_rel_slot;

  logic          cnd_pool_valid;
  logic          pool_cnd_ready = 1'b0;
  logic [ 255:0] cnd_pool_digest;
  logic [   1:0] cnd_pool_src;
  logic          cnd_kat_ok;
  logic          cnd_ctl_kat_fail;

  always #1 clk = ~clk;

  cm_cnd dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rb_valid         (rb_valid),
      .rb_write         (rb_write),
      .rb_func          (rb_func),
      .rb_addr          (rb_addr),
      .rb_wdata         (rb_wdata),
      .rb_be            (rb_be),
      .cnd_rb_hit       (cnd_rb_hit),
      .cnd_rb_rdata     (cnd_rb_rdata),
      .sfe_cnd_blk_valid(sfe_cnd_blk_valid),
      .sfe_cnd_blk_last (sfe_cnd_blk_last),
      .sfe_cnd_blk_slot (sfe_cnd_blk_slot),
      .sfe_cnd_blk_seq  (sfe_cnd_blk_seq),
      .sfe_cnd_blk_data (sfe_cnd_blk_data),
      .cnd_sfe_blk_take (cnd_sfe_blk_take),
      .sfe_cnd_quar     (sfe_cnd_quar),
      .cnd_sfe_rel_valid(cnd_sfe_rel_valid),
      .cnd_sfe_rel_src  (cnd_sfe_rel_src),
      .cnd_sfe_rel_slot (cnd_sfe_rel_slot),
      .cnd_pool_valid   (cnd_pool_valid),
      .pool_cnd_ready   (pool_cnd_ready),
      .cnd_pool_digest  (cnd_pool_digest),
      .cnd_pool_src     (cnd_pool_src),
      .cnd_kat_ok       (cnd_kat_ok),
      .cnd_ctl_kat_fail (cnd_ctl_kat_fail)
  );

  // TEST SETTINGS
  string test_name;
  int win_count;
  int watchdog_cycles;
  int fill_gap_min;
  int fill_gap_max;
  int ready_mode;  // 0 always, 1 random, 2 long stalls
  int ready_percent;
  int quar_percent;
  bit sources_on[SOURCES];
  bit allow_takes;

  // WINDOW TABLE
  logic [1023:0] win_mem[MAX_WIN];
  logic [255:0] dig_mem[MAX_WIN];
  bit started[MAX_WIN];
  bit b0_taken[MAX_WIN];
  bit b1_taken[MAX_WIN];
  bit delivered[MAX_WIN];
  bit released[MAX_WIN];
  bit discarded[MAX_WIN];
  bit abandoned[MAX_WIN];
  bit drop_expected[MAX_WIN];
  int win_slot[MAX_WIN];
  int qmode[MAX_WIN];
  longint qtime[MAX_WIN];
  longint b0_time[MAX_WIN];
  longint b1_time[MAX_WIN];

  // SOURCE MODEL
  int buf_win[SOURCES][2];
  int buf_blk[SOURCES][2];
  int buf_seq[SOURCES][2];
  int buf_cnt[SOURCES];
  int cur_win[SOURCES];
  int cur_blk[SOURCES];
  int fill_timer[SOURCES];
  bit blocked[SOURCES];
  int slot_win[SOURCES][SLOTS];
  int open_b0[SOURCES];  // windows between block 0 and block 1 take
  int elig_count[SOURCES];
  int stamp;

  // COUNTS
  longint cycle;
  int delivered_cnt;
  int dropped_cnt;
  int delivered_since_reset;
  int dropped_since_reset;
  int quar_flags_set;
  int late_flags_set;
  int discards;
  int overruns;
  int takes;
  int releases;
  int kat_fail_pulses;
  int stall_cycles;
  int ready_hold;
  longint first_digest_cycle;
  longint rate_mark_cycle;
  int rate_mark_count;
  int checks;

  function automatic int source_of(int w);
    return w % SOURCES;
  endfunction

  function automatic int next_window(int s, int w);
    int n;
    n = (w == NONE) ? s : w + SOURCES;
    return (n < win_count) ? n : NONE;
  endfunction

  function automatic int free_slot(int s);
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_win[s][i] == NONE) return i;
    end
    return NONE;
  endfunction

  function automatic bit head_eligible(int s);
    int w;
    if (buf_cnt[s] == 0) return 1'b0;
    w = buf_win[s][0];
    if (buf_blk[s][0] == 1) return b0_taken[w] && (cycle - b0_time[w] > BLOCK0_DONE_CYCLES);
    return open_b0[s] == 0;
  endfunction

  function automatic bit older(int stamp_a, int stamp_b);
    return ((stamp_a - stamp_b) & 255) >= 128;
  endfunction

  function automatic int gap();
    return $urandom_range(fill_gap_max, fill_gap_min);
  endfunction

  // MODEL RESET
  // Windows caught in flight by a reset are neither expected nor released.
  task automatic model_reset();
    for (int s = 0; s < SOURCES; s++) begin
      buf_cnt[s] = 0;
      blocked[s] = 1'b0;
      open_b0[s] = 0;
      elig_count[s] = 0;
      for (int i = 0; i < SLOTS; i++) slot_win[s][i] = NONE;
      if (cur_win[s] != NONE && cur_blk[s] == 1) begin
        cur_win[s] = next_window(s, cur_win[s]);
      end
      cur_blk[s] = 0;
    end
    for (int w = 0; w < win_count; w++) begin
      if (started[w] && !released[w] && !discarded[w]) abandoned[w] = 1'b1;
    end
    sfe_cnd_quar <= 16'h0;
    delivered_since_reset = 0;
    dropped_since_reset   = 0;
  endtask

  // DUT OUTPUT EVENTS
  task automatic on_take(int s);
    int w;
    int b;
    takes++;
    if (!allow_takes) $error("block taken from source %0d while takes are not allowed", s);
    if (buf_cnt[s] == 0) begin
      $fatal(1, "take from empty source %0d", s);
    end
    w = buf_win[s][0];
    b = buf_blk[s][0];
    for (int r = 0; r < SOURCES; r++) begin
      if (r != s && elig_count[r] >= ORDER_MARGIN && older(buf_seq[r][0], buf_seq[s][0])) begin
        $error("source %0d taken while the older head of source %0d was eligible", s, r);
      end
    end
    elig_count[s] = 0;
    if (b == 0) begin
      open_b0[s]++;
      b0_taken[w] = 1'b1;
      b0_time[w]  = cycle;
      if (qmode[w] == QM_AFTER_B0) qtime[w] = cycle + $urandom_range(300, 1);
    end else begin
      if (!b0_taken[w]) $error("block 1 of window %0d taken before its block 0", w);
      if (cycle - b0_time[w] < MIN_BLOCK0_CYCLES) begin
        $error("block 1 of window %0d taken %0d cycles after block 0", w, cycle - b0_time[w]);
      end
      open_b0[s]--;
      b1_taken[w] = 1'b1;
      b1_time[w]  = cycle;
      if (qmode[w] == QM_LAST_COMP)
        qtime[w] = cycle + $urandom_range(LAST_COMP_UNTIL, LAST_COMP_FROM);
    end
    checks++;
    buf_win[s][0] = buf_win[s][1];
    buf_blk[s][0] = buf_blk[s][1];
    buf_seq[s][0] = buf_seq[s][1];
    buf_cnt[s]--;
  endtask

  task automatic on_accept();
    int found;
    found = NONE;
    for (int w = cnd_pool_src; w < win_count; w += SOURCES) begin
      if (b1_taken[w] && !delivered[w] && !released[w] && !abandoned[w] &&
          dig_mem[w] === cnd_pool_digest) begin
        found = w;
      end
    end
    if (found == NONE) begin
      $error("digest %h from source %0d matches no outstanding window", cnd_pool_digest,
             cnd_pool_src);
      return;
    end
    if (drop_expected[found]) $error("quarantined window %0d was delivered", found);
    delivered[found] = 1'b1;
    delivered_cnt++;
    delivered_since_reset++;
    checks++;
    if (first_digest_cycle < 0) first_digest_cycle = cycle;
    if (qmode[found] == QM_AFTER_LEFT) qtime[found] = cycle + 1;
  endtask

  task automatic on_release(int s, int slot);
    int w;
    w = slot_win[s][slot];
    releases++;
    if (w == NONE) begin
      $error("release of free slot %0d of source %0d", slot, s);
      return;
    end
    if (!b1_taken[w]) $error("window %0d released before its block 1 was taken", w);
    if (!delivered[w] && !drop_expected[w])
      $error("window %0d released but neither delivered nor quarantined", w);
    if (!delivered[w]) begin
      dropped_cnt++;
      dropped_since_reset++;
    end
    released[w] = 1'b1;
    slot_win[s][slot] = NONE;
    sfe_cnd_quar[4*s+slot] <= 1'b0;
    checks++;
  endtask

  // QUARANTINE EVENTS
  task automatic discard_window(int w);
    int s;
    int keep;
    s = source_of(w);
    keep = 0;
    for (int i = 0; i < buf_cnt[s]; i++) begin
      if (buf_win[s][i] != w) begin
        buf_win[s][keep] = buf_win[s][i];
        buf_blk[s][keep] = buf_blk[s][i];
        buf_seq[s][keep] = buf_seq[s][i];
        keep++;
      end
    end
    buf_cnt[s] = keep;
    elig_count[s] = 0;
    slot_win[s][win_slot[w]] = NONE;
    if (cur_win[s] == w) begin
      cur_win[s] = next_window(s, w);
      cur_blk[s] = 0;
    end
    discarded[w] = 1'b1;
    discards++;
  endtask

  task automatic quarantine_events();
    for (int w = 0; w < win_count; w++) begin
      int s;
      if (qtime[w] != cycle || abandoned[w] || released[w] || discarded[w]) continue;
      s = source_of(w);
      case (qmode[w])
        QM_BEFORE_B0: begin
          if (started[w] && !b0_taken[w]) begin
            discard_window(w);
          end else if (b0_taken[w] && !b1_taken[w]) begin
            sfe_cnd_quar[4*s+win_slot[w]] <= 1'b1;
            drop_expected[w] = 1'b1;
            quar_flags_set++;
          end
        end
        QM_AFTER_B0, QM_LAST_COMP: begin
          if (!delivered[w] && !(b1_taken[w] && cycle > b1_time[w] + LAST_COMP_UNTIL)) begin
            sfe_cnd_quar[4*s+win_slot[w]] <= 1'b1;
            drop_expected[w] = 1'b1;
            quar_flags_set++;
          end
        end
        QM_AFTER_LEFT: begin
          if (slot_win[s][win_slot[w]] == w) begin
            sfe_cnd_quar[4*s+win_slot[w]] <= 1'b1;
            late_flags_set++;
          end
        end
        default: ;
      endcase
    end
  endtask

  // SOURCE FILLS
  task automatic source_fills();
    for (int s = 0; s < SOURCES; s++) begin
      int w;
      int slot;
      if (!sources_on[s]) continue;
      if (fill_timer[s] > 0) begin
        fill_timer[s]--;
        continue;
      end
      w = cur_win[s];
      if (w == NONE) continue;
      slot = (cur_blk[s] == 0) ? free_slot(s) : win_slot[w];
      if (buf_cnt[s] == 2 || slot == NONE) begin
        if (!blocked[s]) overruns++;
        blocked[s] = 1'b1;
        continue;
      end
      blocked[s] = 1'b0;
      if (cur_blk[s] == 0) begin
        started[w] = 1'b1;
        win_slot[w] = slot;
        slot_win[s][slot] = w;
        if (qmode[w] == QM_BEFORE_B0) qtime[w] = cycle + $urandom_range(400, 1);
      end
      buf_win[s][buf_cnt[s]] = w;
      buf_blk[s][buf_cnt[s]] = cur_blk[s];
      buf_seq[s][buf_cnt[s]] = stamp;
      buf_cnt[s]++;
      stamp = (stamp + 1) % 256;
      if (cur_blk[s] == 0) begin
        cur_blk[s] = 1;
      end else begin
        cur_win[s] = next_window(s, w);
        cur_blk[s] = 0;
      end
      fill_timer[s] = gap();
    end
  endtask

  task automatic drive_sources();
    for (int s = 0; s < SOURCES; s++) begin
      int w;
      w = buf_win[s][0];
      sfe_cnd_blk_valid[s] <= (buf_cnt[s] > 0);
      if (buf_cnt[s] > 0) begin
        sfe_cnd_blk_last[s] <= buf_blk[s][0][0];
        sfe_cnd_blk_slot[2*s+:2] <= win_slot[w][1:0];
        sfe_cnd_blk_seq[8*s+:8] <= buf_seq[s][0][7:0];
        sfe_cnd_blk_data[512*s+:512]   <= (buf_blk[s][0] == 0) ? win_mem[w][1023:512] : win_mem[w][511:0];
      end
    end
  endtask

  task automatic drive_ready();
    case (ready_mode)
      0: pool_cnd_ready <= 1'b1;
      1: pool_cnd_ready <= ($urandom_range(99, 0) < ready_percent);
      default: begin
        if (ready_hold > 0) begin
          ready_hold--;
        end else if (pool_cnd_ready) begin
          pool_cnd_ready <= 1'b0;
          ready_hold = $urandom_range(3000, 500);
        end else begin
          pool_cnd_ready <= 1'b1;
          ready_hold = $urandom_range(200, 1);
        end
      end
    endcase
  endtask

  // MODEL CLOCK
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      sfe_cnd_blk_valid <= 4'b0;
    end else begin
      if (cnd_ctl_kat_fail) kat_fail_pulses++;
      if (cnd_pool_valid && !pool_cnd_ready) stall_cycles++;
      for (int s = 0; s < SOURCES; s++) begin
        elig_count[s] = head_eligible(s) ? elig_count[s] + 1 : 0;
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (cnd_sfe_blk_take[s]) on_take(s);
      end
      if (cnd_pool_valid && pool_cnd_ready) on_accept();
      if (cnd_sfe_rel_valid) on_release(cnd_sfe_rel_src, cnd_sfe_rel_slot);
      quarantine_events();
      source_fills();
      drive_sources();
      drive_ready();
    end
  end

  // REGISTER ACCESS
  task automatic reg_read(input logic [5:0] func, input logic [15:0] addr, output logic [31:0] data,
                          output logic hit);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= 1'b0;
    rb_func  <= func;
    rb_addr  <= addr;
    rb_be    <= 4'hF;
    @(posedge clk);
    rb_valid <= 1'b0;
    @(negedge clk);
    data = cnd_rb_rdata;
    hit  = cnd_rb_hit;
  endtask

  task automatic reg_write(input logic [5:0] func, input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] be, output logic hit, output logic [31:0] rdata);
    @(posedge clk);
    rb_valid <= 1'b1;
    rb_write <= 1'b1;
    rb_func  <= func;
    rb_addr  <= addr;
    rb_wdata <= data;
    rb_be    <= be;
    @(posedge clk);
    rb_valid <= 1'b0;
    rb_write <= 1'b0;
    @(negedge clk);
    hit   = cnd_rb_hit;
    rdata = cnd_rb_rdata;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic hit;
    reg_read(6'd0, addr, data, hit);
    if (!hit) $error("%s: register %h not hit", what, addr);
    if (data !== expected)
      $error("%s: register %h read %h, expected %h", what, addr, data, expected);
    checks++;
  endtask

  task automatic pf_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] be);
    logic hit;
    logic [31:0] rdata;
    reg_write(6'd0, addr, data, be, hit, rdata);
    if (!hit) $error("write to %h not hit", addr);
    if (rdata !== 32'h0) $error("write to %h returned data %h", addr, rdata);
    checks++;
  endtask

  task automatic wait_kat_done(input int limit);
    logic [31:0] data;
    logic hit;
    for (int i = 0; i < limit; i += 8) begin
      reg_read(6'd0, ADDR_CND_STATUS, data, hit);
      if (!data[0]) return;
      repeat (6) @(posedge clk);
    end
    $fatal(1, "known-answer test still busy after %0d cycles", limit);
  endtask

  task automatic wait_delivered(input int count);
    while (delivered_cnt < count) @(posedge clk);
  endtask

  function automatic bit all_settled();
    for (int s = 0; s < SOURCES; s++) begin
      if (sources_on[s] && cur_win[s] != NONE) return 1'b0;
    end
    for (int w = 0; w < win_count; w++) begin
      if (!sources_on[source_of(w)]) continue;
      if (started[w] && !released[w] && !discarded[w] && !abandoned[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // REGISTER MAP CHECKS
  task automatic check_register_map();
    logic [31:0] data;
    logic hit;
    int kat_pulses_before;
    reg_read(6'd1, ADDR_CND_STATUS, data, hit);
    if (hit || data !== 32'h0) $error("CND_STATUS hit for a VF");
    reg_read(6'd32, ADDR_CND_DIGESTS, data, hit);
    if (hit) $error("CND_DIGESTS hit for a VF");
    reg_read(6'd0, 16'h4510, data, hit);
    if (hit) $error("unused offset 0x4510 hit");
    reg_read(6'd0, 16'h4400, data, hit);
    if (hit) $error("source register 0x4400 hit by the conditioner");
    expect_read(ADDR_CND_CTRL, 32'h0, "CND_CTRL reads zero");
    expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED}, "status after pass");
    pf_write(ADDR_CND_STATUS, 32'hFFFF_FFFF, 4'hF);
    pf_write(ADDR_CND_DIGESTS, 32'hFFFF_FFFF, 4'hF);
    expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED}, "status ignores writes");
    kat_pulses_before = kat_fail_pulses;
    pf_write(ADDR_CND_CTRL, 32'h0000_0001, 4'hE);
    expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED},
                "KAT_RUN without byte 0 enable");
    reg_write(6'd3, ADDR_CND_CTRL, 32'h1, 4'hF, hit, data);
    if (hit) $error("CND_CTRL hit for a VF");
    expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED},
                "KAT_RUN from a VF ignored");
    checks += 5;
  endtask

  // SUMMARY AND FINAL CHECKS
  task automatic finish_test();
    int expected_drops;
    repeat (50) @(posedge clk);
    expected_drops = 0;
    for (int w = 0; w < win_count; w++) begin
      if (!sources_on[source_of(w)] || abandoned[w] || discarded[w]) continue;
      if (!released[w]) $error("window %0d never released", w);
      if (!delivered[w] && !drop_expected[w]) $error("window %0d neither delivered nor dropped", w);
      if (delivered[w] && drop_expected[w]) $error("window %0d both delivered and dropped", w);
    end
    if (dropped_cnt != quar_flags_set) begin
      $error("%0d windows dropped, %0d quarantined after hand-over", dropped_cnt, quar_flags_set);
    end
    expect_read(ADDR_CND_DIGESTS, delivered_since_reset, "CND_DIGESTS");
    expect_read(ADDR_CND_QDROPS, dropped_since_reset, "CND_QDROPS");
    $display(
        "tb_cnd %s: %0d cycles, %0d takes, %0d digests matched by Python SHA-256, %0d quarantined and dropped, %0d late flags ignored, %0d discarded before hand-over, %0d releases, %0d stall cycles, %0d source overruns, %0d KAT failure pulses, %0d checks",
        test_name, cycle, takes, delivered_cnt, dropped_cnt, late_flags_set, discards, releases,
        stall_cycles, overruns, kat_fail_pulses, checks);
    $finish;
  endtask

  task automatic report_rate(input string what);
    real per_window;
    if (delivered_cnt - rate_mark_count < 2) begin
      $error("%s: too few digests to measure", what);
      return;
    end
    per_window = real'(cycle - rate_mark_cycle) / real'(delivered_cnt - rate_mark_count);
    $display("tb_cnd %s: %0d digests in %0d cycles, %.1f cycles per window", what,
             delivered_cnt - rate_mark_count, cycle - rate_mark_cycle, per_window);
  endtask

  // WATCHDOG
  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 600000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles, %0d of %0d windows delivered", watchdog_cycles, delivered_cnt,
           win_count);
  end

  // STIMULUS
  initial begin
    int fd;
    int seed;
    logic [31:0] data;
    logic hit;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    fd = $fopen("count.txt", "r");
    if (fd == 0) $fatal(1, "count.txt missing; run gen_vectors.py first");
    void'($fscanf(fd, "%d", win_count));
    $fclose(fd);
    if (win_count > MAX_WIN) $fatal(1, "too many windows");
    $readmemh("windows.hex", win_mem);
    $readmemh("digests.hex", dig_mem);

    for (int w = 0; w < MAX_WIN; w++) begin
      win_slot[w] = 0;
      qmode[w]    = QM_NONE;
      qtime[w]    = -1;
    end
    for (int s = 0; s < SOURCES; s++) begin
      cur_win[s]    = next_window(s, NONE);
      cur_blk[s]    = 0;
      buf_cnt[s]    = 0;
      open_b0[s]    = 0;
      elig_count[s] = 0;
      sources_on[s] = 1'b1;
      for (int i = 0; i < SLOTS; i++) slot_win[s][i] = NONE;
    end
    cycle              = 0;
    first_digest_cycle = -1;
    stamp              = $urandom_range(255, 0);
    fill_gap_min       = 0;
    fill_gap_max       = 900;
    ready_mode         = 1;
    ready_percent      = 70;
    quar_percent       = 0;
    allow_takes        = 1'b1;

    case (test_name)
      "random": ;
      "backlog": begin
        fill_gap_max = 0;
        ready_mode   = 0;
        for (int s = 1; s < SOURCES; s++) sources_on[s] = 1'b0;
      end
      "stall": begin
        fill_gap_max = 600;
        ready_mode   = 2;
      end
      "quar": quar_percent = 40;
      "rate": begin
        fill_gap_min = 511;
        fill_gap_max = 511;
        ready_mode   = 0;
      end
      "kat", "kat_fail", "reset": ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    for (int w = 0; w < win_count; w++) begin
      if ($urandom_range(99, 0) < quar_percent)
        qmode[w] = $urandom_range(QM_AFTER_LEFT, QM_BEFORE_B0);
    end
    for (int s = 0; s < SOURCES; s++) begin
      fill_timer[s] = (test_name == "rate") ? 128 * s : gap();
    end

    // Reset and the known-answer test at start-up
    if (test_name == "kat_fail") begin
      force dut.u_round.e_low_s1[0] = 1'b1;
      allow_takes = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_kat_done(4000);

    if (test_name == "kat_fail") begin
      expect_read(ADDR_CND_STATUS, {28'h0, STATUS_FAIL}, "status after failed KAT at reset");
      if (kat_fail_pulses != 1) $error("%0d failure pulses after a failed KAT", kat_fail_pulses);
      if (cnd_kat_ok) $error("cnd_kat_ok set after a failed KAT");
      repeat (3000) @(posedge clk);
      if (delivered_cnt != 0 || takes != 0) $error("conditioner worked after a failed KAT");
      release dut.u_round.e_low_s1[0];
      allow_takes = 1'b1;
      pf_write(ADDR_CND_CTRL, 32'h1, 4'h1);
      wait_kat_done(4000);
    end
    expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED}, "status after KAT pass");
    if (!cnd_kat_ok) $error("cnd_kat_ok low after a passed KAT");

    case (test_name)
      "backlog": begin
        // One source alone first, so a context is free while block 1 waits for block 0
        wait_delivered(12);
        rate_mark_cycle = cycle;
        rate_mark_count = delivered_cnt;
        for (int s = 1; s < SOURCES; s++) sources_on[s] = 1'b1;
        wait_delivered(24);
        rate_mark_cycle = cycle;
        rate_mark_count = delivered_cnt;
        wait_delivered(win_count * 3 / 4);
        report_rate("capacity with four saturated sources");
      end
      "rate": begin
        wait_delivered(16);
        rate_mark_cycle = cycle;
        rate_mark_count = delivered_cnt;
        wait_delivered(win_count * 3 / 4);
        report_rate("four full-rate sources");
        if (overruns != 0) $error("%0d source overruns at full rate", overruns);
      end
      "kat": begin
        check_register_map();
        wait_delivered(win_count / 4);
        pf_write(ADDR_CND_CTRL, 32'h1, 4'h1);
        reg_read(6'd0, ADDR_CND_STATUS, data, hit);
        if (data[3:0] !== STATUS_BUSY && data[3:0] !== (STATUS_BUSY | STATUS_PASS)) begin
          $error("status %h during a rerun", data);
        end
        wait_kat_done(20000);
        expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED}, "status after rerun");
        if (kat_fail_pulses != 0) $error("failure pulse from a passing KAT");
      end
      "kat_fail": begin
        // A rerun that fails in mid-traffic, then one that passes
        wait_delivered(win_count / 4);
        pf_write(ADDR_CND_CTRL, 32'h1, 4'h1);
        wait (dut.kat_state_q == 3'd1);
        force dut.u_round.a_low_s1[5] = 1'b0;
        wait_kat_done(20000);
        allow_takes = 1'b0;
        expect_read(ADDR_CND_STATUS, {28'h0, STATUS_FAIL}, "status after failed rerun");
        if (kat_fail_pulses != 2)
          $error("%0d failure pulses after two failed KATs", kat_fail_pulses);
        begin
          int delivered_before;
          delivered_before = delivered_cnt;
          repeat (3000) @(posedge clk);
          if (delivered_cnt != delivered_before) $error("digest delivered after a failed KAT");
        end
        release dut.u_round.a_low_s1[5];
        allow_takes = 1'b1;
        pf_write(ADDR_CND_CTRL, 32'h1, 4'h1);
        wait_kat_done(4000);
        expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED},
                    "status after recovery");
      end
      "reset": begin
        wait_delivered(win_count / 3);
        repeat ($urandom_range(300, 1)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        // Access in the first cycle after reset ends
        rst_n    <= 1'b1;
        rb_valid <= 1'b1;
        rb_write <= 1'b0;
        rb_func  <= 6'd0;
        rb_addr  <= ADDR_CND_STATUS;
        rb_be    <= 4'hF;
        @(posedge clk);
        rb_valid <= 1'b0;
        @(negedge clk);
        if (!cnd_rb_hit || cnd_rb_rdata !== {28'h0, STATUS_BUSY}) begin
          $error("first access after reset: hit %b data %h", cnd_rb_hit, cnd_rb_rdata);
        end
        checks++;
        wait_kat_done(4000);
        expect_read(ADDR_CND_STATUS, {28'h0, STATUS_PASS | STATUS_ENABLED}, "status after reset");
        expect_read(ADDR_CND_DIGESTS, delivered_since_reset, "CND_DIGESTS after reset");
      end
      default: ;
    endcase

    while (!all_settled()) @(posedge clk);
    finish_test();
  end

  // No digest and no take before the first pass
  initial begin
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (cnd_kat_ok) break;
      if (cnd_pool_valid || cnd_sfe_blk_take != 4'b0) $error("activity before the KAT passed");
    end
  end

endmodule
