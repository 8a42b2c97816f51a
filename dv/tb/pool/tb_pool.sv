module tb_pool;

  localparam int NFUNC = 33;
  localparam int NBANK = 9;
  localparam int POOL_WORDS = 512;
  localparam int WATCHDOG = 400_000;

  localparam logic [15:0] FN_LEVEL = 16'h0004;
  localparam logic [15:0] FN_DED = 16'h0008;
  localparam logic [15:0] FN_WORDS = 16'h000C;
  localparam logic [15:0] FN_SEEDS = 16'h0028;
  localparam logic [15:0] POOL_ZERO = 16'h4600;
  localparam logic [15:0] POOL_SEC = 16'h4604;
  localparam logic [15:0] POOL_DED = 16'h4608;
  localparam logic [15:0] POOL_CFG = 16'h4700;

  // DUT PORTS
  logic         clk = 0;
  logic         rst_n = 0;
  logic         cnd_pool_valid = 0;
  logic         pool_cnd_ready;
  logic [255:0] cnd_pool_digest = '0;
  logic [  1:0] cnd_pool_src = 2'd0;
  logic         hrt_pool_req_valid = 0;
  logic         pool_hrt_req_ready;
  logic [  5:0] hrt_pool_req_func = '0;
  logic [  3:0] hrt_pool_req_words = '0;
  logic         pool_hrt_gnt_valid;
  logic [  3:0] pool_hrt_gnt_words;
  logic         pool_hrt_gnt_blocked;
  logic [329:0] pool_hrt_level;
  logic         pool_hrt_word_valid;
  logic [ 31:0] pool_hrt_word_data;
  logic         pool_hrt_word_bad;
  logic [ 32:0] pool_hrt_nonempty;
  logic [ 32:0] hrt_pool_wait = '0;
  logic [ 32:0] claim_extra = '0;  // claims of reads served at once
  logic [ 32:0] wait_q = '0;
  wire  [ 32:0] hrt_pool_claim = wait_q | claim_extra;

  // Tests change hrt_pool_wait at any point of a cycle; the pool sees it from
  // the next falling edge, as it would a flop output.
  always @(negedge clk) wait_q <= hrt_pool_wait;
  logic        hrt_pool_act_valid = 0;
  logic [ 5:0] hrt_pool_act_func = '0;
  logic        dma_pool_req_valid = 0;
  logic        pool_dma_req_ready;
  logic [ 5:0] dma_pool_req_func = '0;
  logic        pool_dma_gnt_valid;
  logic        pool_dma_gnt_ok;
  logic        pool_dma_word_valid;
  logic [31:0] pool_dma_word_data;
  logic        pool_dma_word_bad;
  logic [32:0] pool_dma_avail;
  logic [32:0] dma_pool_ring_on = '0;
  logic        rb_valid = 0;
  logic        rb_write = 0;
  logic [ 5:0] rb_func = '0;
  logic [15:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [ 3:0] rb_be = '0;
  logic        pool_rb_hit;
  logic [31:0] pool_rb_rdata;
  logic [32:0] ctl_flr_busy = '0;
  wire  [32:0] ctl_func_ok = ~ctl_flr_busy;
  logic [32:0] pool_flr_done;
  logic        pool_ctl_ded_valid;
  logic [ 5:0] pool_ctl_ded_func;
  logic         seed_req_valid = 0;
  logic         seed_req_ready;
  logic [  5:0] seed_req_instance = '0;
  logic         seed_req_gen = 0;
  logic         seed_rsp_valid;
  logic         seed_rsp_ready = 1;
  logic [  5:0] seed_rsp_instance;
  logic         seed_rsp_gen;
  logic [127:0] seed_rsp_data;
  logic         seed_rsp_last;
  logic [  1:0] seed_rsp_status;
  logic [  7:0] sfe_src_state = 8'h55;  // every source healthy

  always #1 clk = ~clk;

  cm_pool dut (
      .hrt_pool_wait(wait_q),
      .*
  );

  // REFERENCE MODEL STATE
  int unsigned pool_q[NFUNC][$];  // words a take can get, oldest first
  int unsigned write_addr[NFUNC];
  int cap[NFUNC];
  int weight[NFUNC];
  bit zeroizing[NFUNC];
  int digests_to[NFUNC];
  int words_to[NFUNC];
  int granted_to[NFUNC];
  int ded_seen[NFUNC];
  int sec_flips;
  int ded_flips;
  bit [255:0] sent_q[$];
  int drr_order[$];  // function of each written digest
  int unsigned hrt_expect[$];
  int hrt_expect_func[$];
  int unsigned dma_expect[$];
  int dma_expect_func[$];
  int unsigned bad_words[$];  // stored words with two flipped bits
  int checks;
  int errors;
  longint cycle;
  bit model_on;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  function automatic void model_reset();
    for (int f = 0; f < NFUNC; f++) begin
      pool_q[f].delete();
      write_addr[f] = 0;
      cap[f] = 64;
      weight[f] = 8;
      zeroizing[f] = 0;
    end
    sent_q.delete();
    hrt_expect.delete();
    hrt_expect_func.delete();
    dma_expect.delete();
    dma_expect_func.delete();
  endfunction

  function automatic int cap_words(int f);
    int blocks = cap[f];
    if (dma_pool_ring_on[f] && blocks < 4) blocks = 4;
    return blocks * 8;
  endfunction

  // DIGEST SOURCE
  bit source_on;
  int gap_min = 2;
  int gap_max = 12;
  int digests_sent;

  function automatic logic [255:0] new_digest();
    logic [255:0] d;
    for (int i = 0; i < 8; i++) begin
      int unsigned w;
      do w = $urandom(); while (w == 0);
      d[32*i+:32] = w;
    end
    return d;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (source_on && rst_n && !cnd_pool_valid) begin
        repeat ($urandom_range(gap_max, gap_min)) @(posedge clk);
        if (source_on && rst_n) begin
          cnd_pool_digest <= new_digest();
          cnd_pool_valid  <= 1;
          do @(posedge clk); while (!(pool_cnd_ready && cnd_pool_valid) && rst_n);
          cnd_pool_valid <= 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cnd_pool_valid && pool_cnd_ready) begin
      sent_q.push_back(cnd_pool_digest);
      digests_sent++;
    end
  end

  // RAM ACCESS
  function automatic logic [38:0] ram_peek(int bank, int addr);
    case (bank)
      0: return dut.u_sram.g_bank[0].u_ram.g_macro.u_macro.mem[addr];
      1: return dut.u_sram.g_bank[1].u_ram.g_macro.u_macro.mem[addr];
      2: return dut.u_sram.g_bank[2].u_ram.g_macro.u_macro.mem[addr];
      3: return dut.u_sram.g_bank[3].u_ram.g_macro.u_macro.mem[addr];
      4: return dut.u_sram.g_bank[4].u_ram.g_macro.u_macro.mem[addr];
      5: return dut.u_sram.g_bank[5].u_ram.g_macro.u_macro.mem[addr];
      6: return dut.u_sram.g_bank[6].u_ram.g_macro.u_macro.mem[addr];
      7: return dut.u_sram.g_bank[7].u_ram.g_macro.u_macro.mem[addr];
      default: return dut.u_sram.g_bank[8].u_ram.g_macro.u_macro.mem[addr];
    endcase
  endfunction

  function automatic void ram_poke(int bank, int addr, logic [38:0] value);
    case (bank)
      0: dut.u_sram.g_bank[0].u_ram.g_macro.u_macro.mem[addr] = value;
      1: dut.u_sram.g_bank[1].u_ram.g_macro.u_macro.mem[addr] = value;
      2: dut.u_sram.g_bank[2].u_ram.g_macro.u_macro.mem[addr] = value;
      3: dut.u_sram.g_bank[3].u_ram.g_macro.u_macro.mem[addr] = value;
      4: dut.u_sram.g_bank[4].u_ram.g_macro.u_macro.mem[addr] = value;
      5: dut.u_sram.g_bank[5].u_ram.g_macro.u_macro.mem[addr] = value;
      6: dut.u_sram.g_bank[6].u_ram.g_macro.u_macro.mem[addr] = value;
      7: dut.u_sram.g_bank[7].u_ram.g_macro.u_macro.mem[addr] = value;
      default: dut.u_sram.g_bank[8].u_ram.g_macro.u_macro.mem[addr] = value;
    endcase
  endfunction

  // Flips bits of the word at position index of a pool, counted from its oldest word
  task automatic corrupt(int f, int index, int flips);
    int addr = (write_addr[f] - pool_q[f].size() + index) % POOL_WORDS;
    logic [38:0] code = ram_peek(f / 4, (f % 4) * POOL_WORDS + addr);
    int first = $urandom_range(38, 0);
    int second;
    do second = $urandom_range(38, 0); while (second == first);
    code[first] = ~code[first];
    if (flips == 2) begin
      code[second] = ~code[second];
      bad_words.push_back(pool_q[f][index]);
      ded_flips++;
    end else begin
      sec_flips++;
    end
    ram_poke(f / 4, (f % 4) * POOL_WORDS + addr, code);
  endtask

  // REFILL MONITOR AT THE BANK PINS
  int          refill_func = -1;
  int unsigned refill_words     [$];
  int          refill_first;

  function automatic void refill_commit(int f);
    logic [255:0] digest;
    if (sent_q.size() == 0) begin
      fail($sformatf("pool %0d written with no digest sent", f));
      return;
    end
    digest = sent_q.pop_front();
    for (int i = 0; i < 8; i++) begin
      if (refill_words[i] != digest[32*i+:32]) begin
        fail($sformatf(
             "pool %0d word %0d is %h, digest has %h", f, i, refill_words[i], digest[32*i+:32]));
      end
    end
    if (refill_first != write_addr[f]) begin
      fail($sformatf("pool %0d refill at %0d, write pointer %0d", f, refill_first, write_addr[f]));
    end
    write_addr[f] = (write_addr[f] + 8) % POOL_WORDS;
    drr_order.push_back(f);
    checks++;
    if (zeroizing[f]) return;
    foreach (refill_words[i]) pool_q[f].push_back(refill_words[i]);
    digests_to[f]++;
    if (pool_q[f].size() > cap_words(f)) begin
      fail($sformatf(
           "pool %0d holds %0d words over its cap of %0d", f, pool_q[f].size(), cap_words(f)));
    end
  endfunction

  function automatic void refill_word(int bank, int addr, logic [38:0] code);
    int f = bank * 4 + addr / POOL_WORDS;
    if (refill_func != f && refill_words.size() != 0) begin
      fail($sformatf("refill of pool %0d interleaved with pool %0d", refill_func, f));
    end
    if (refill_words.size() == 0) refill_first = addr % POOL_WORDS;
    if (addr % POOL_WORDS != (refill_first + refill_words.size()) % POOL_WORDS) begin
      fail($sformatf("pool %0d refill word out of place at %0d", f, addr % POOL_WORDS));
    end
    refill_func = f;
    refill_words.push_back(code[31:0]);
    if (refill_words.size() == 8) begin
      refill_commit(f);
      refill_words.delete();
    end
  endfunction

  for (genvar b = 0; b < NBANK; b++) begin : g_monitor
    wire        ce = dut.u_sram.g_bank[b].u_ram.ce;
    wire        we = dut.u_sram.g_bank[b].u_ram.we;
    wire [10:0] addr = dut.u_sram.g_bank[b].u_ram.addr;
    wire [38:0] wdata = dut.u_sram.g_bank[b].u_ram.wdata;
    always @(posedge clk) begin
      // A zero word is a sweep, because the source never sends one
      if (rst_n && model_on && ce && we && wdata[31:0] != 0) refill_word(b, addr, wdata);
    end
  end

  // WORD STREAM MONITORS
  function automatic void check_word(string name, ref int unsigned expect_q[$],
                                     ref int expect_func[$], input logic [31:0] data,
                                     input logic bad);
    int unsigned want;
    int f;
    int at;
    if (expect_q.size() == 0) begin
      fail($sformatf("%s word %h with no grant open", name, data));
      return;
    end
    want = expect_q.pop_front();
    f = expect_func.pop_front();
    at = -1;
    foreach (bad_words[i]) if (bad_words[i] == want) at = i;
    if (at >= 0) begin
      if (!bad)
        fail($sformatf("%s word %h of pool %0d had two flipped bits, not marked bad", name, want, f
             ));
      bad_words.delete(at);
    end else if (bad) begin
      fail($sformatf("%s word of pool %0d marked bad", name, f));
    end else if (data !== want) begin
      fail($sformatf("%s word of pool %0d is %h, expected %h", name, f, data, want));
    end else begin
      words_to[f]++;
    end
    checks++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (pool_hrt_word_valid)
        check_word("held-read", hrt_expect, hrt_expect_func, pool_hrt_word_data, pool_hrt_word_bad);
      if (pool_dma_word_valid)
        check_word("DMA", dma_expect, dma_expect_func, pool_dma_word_data, pool_dma_word_bad);
      if (pool_ctl_ded_valid) ded_seen[pool_ctl_ded_func]++;
    end
  end

  // REGISTER BUS
  semaphore rb_lock = new(1);

  task automatic rb_access(bit write, int f, logic [15:0] addr, logic [31:0] data,
                           output logic [31:0] rdata, output bit hit);
    rb_lock.get();
    @(negedge clk);
    rb_valid = 1;
    rb_write = write;
    rb_func = f;
    rb_addr = addr;
    rb_wdata = data;
    rb_be = 4'hF;
    @(negedge clk);
    rb_valid = 0;
    rb_write = 0;
    hit = pool_rb_hit;
    rdata = pool_rb_rdata;
    rb_lock.put();
  endtask

  task automatic reg_write(int f, logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit hit;
    rb_access(1, f, addr, data, unused, hit);
    if (!hit) fail($sformatf("write to %h of function %0d not taken", addr, f));
  endtask

  task automatic reg_read(int f, logic [15:0] addr, output logic [31:0] data);
    bit hit;
    rb_access(0, f, addr, 0, data, hit);
    if (!hit) fail($sformatf("read of %h of function %0d not taken", addr, f));
  endtask

  task automatic reg_expect(int f, logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    reg_read(f, addr, data);
    checks++;
    if (data !== want) fail($sformatf("%s reads %h, expected %h", what, data, want));
  endtask

  task automatic set_cfg(int f, int w, int c);
    reg_write(0, POOL_CFG + 4 * f, {17'd0, 7'(c), 4'd0, 4'(w)});
    weight[f] = w < 1 ? 1 : (w > 8 ? 8 : w);
    cap[f] = c < 2 ? 2 : (c > 64 ? 64 : c);
  endtask

  // TAKES
  semaphore take_lock = new(1);

  task automatic hrt_take(int f, int words, output int granted);
    int level_accept;
    take_lock.get();
    @(negedge clk);
    hrt_pool_req_valid = 1;
    hrt_pool_req_func  = f;
    hrt_pool_req_words = words;
    do @(posedge clk); while (!pool_hrt_req_ready);
    level_accept = pool_q[f].size();
    @(negedge clk);
    hrt_pool_req_valid = 0;
    while (!pool_hrt_gnt_valid) @(posedge clk);
    granted = pool_hrt_gnt_words;
    granted_to[f] += granted;
    checks++;
    if (pool_hrt_gnt_blocked && granted != 0) fail("a refused take carries words");
    if (model_on) begin
      int low = zeroizing[f] ? 0 : (words < level_accept ? words : level_accept);
      int high = zeroizing[f] ? 0 : (words < pool_q[f].size() ? words : pool_q[f].size());
      checks++;
      if (granted < low || granted > high)
        fail($sformatf(
             "held read of %0d words from pool %0d granted %0d, level %0d to %0d",
             words,
             f,
             granted,
             level_accept,
             pool_q[f].size()
             ));
      else
        for (int i = 0; i < granted; i++) begin
          hrt_expect.push_back(pool_q[f].pop_front());
          hrt_expect_func.push_back(f);
        end
    end
    @(negedge clk);
    take_lock.put();
  endtask

  task automatic dma_take(int f, output bit ok);
    int level_accept;
    bit waited;
    take_lock.get();
    @(negedge clk);
    dma_pool_req_valid = 1;
    dma_pool_req_func  = f;
    do @(posedge clk); while (!pool_dma_req_ready);
    level_accept = pool_q[f].size();
    waited = hrt_pool_claim[f];
    @(negedge clk);
    dma_pool_req_valid = 0;
    waited |= hrt_pool_claim[f];
    while (!pool_dma_gnt_valid) @(posedge clk);
    ok = pool_dma_gnt_ok;
    if (ok) granted_to[f] += 16;
    if (model_on) begin
      checks++;
      if (ok && (pool_q[f].size() < 16 || zeroizing[f] || waited))
        fail($sformatf("DMA granted on pool %0d with level %0d", f, pool_q[f].size()));
      else if (!ok && level_accept >= 16 && !zeroizing[f] && !waited)
        fail($sformatf("DMA refused on pool %0d with level %0d", f, level_accept));
      else if (ok)
        for (int i = 0; i < 16; i++) begin
          dma_expect.push_back(pool_q[f].pop_front());
          dma_expect_func.push_back(f);
        end
    end
    @(negedge clk);
    take_lock.put();
  endtask

  task automatic activate(int f);
    @(negedge clk);
    hrt_pool_act_valid = 1;
    hrt_pool_act_func  = f;
    @(negedge clk);
    hrt_pool_act_valid = 0;
  endtask

  task automatic wait_level(int f, int words, int timeout);
    int waited = 0;
    while (pool_q[f].size() < words && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (pool_q[f].size() < words)
      fail($sformatf("pool %0d stuck at %0d words, waiting for %0d", f, pool_q[f].size(), words));
  endtask

  task automatic drain_streams();
    repeat (40) @(posedge clk);
    if (hrt_expect.size() != 0 || dma_expect.size() != 0)
      fail($sformatf(
           "%0d held-read and %0d DMA words never delivered", hrt_expect.size(), dma_expect.size()
           ));
  endtask

  // Reads everything left in every pool and checks the level registers on the way
  task automatic check_levels();
    for (int f = 0; f < NFUNC; f++) reg_expect(f, FN_LEVEL, pool_q[f].size(), "FN_LEVEL");
  endtask

  // Starts a PF zeroize of one pool (or all) and waits for the busy bit to clear
  task automatic zeroize(int f, bit all, int timeout);
    logic [31:0] data;
    int waited = 0;
    for (int g = 0; g < NFUNC; g++)
      if (all || g == f) begin
        zeroizing[g] = 1;
        pool_q[g].delete();
      end
    reg_write(0, POOL_ZERO, {22'd0, 1'b1, all, 2'd0, 6'(f)});
    do begin
      reg_read(0, POOL_ZERO, data);
      waited += 2;
    end while (data[16] && waited < timeout);
    if (data[16]) fail("zeroize still busy");
    for (int g = 0; g < NFUNC; g++)
      if (all || g == f) begin
        zeroizing[g]  = 0;
        write_addr[g] = 0;
      end
  endtask

  task automatic check_swept(int f);
    // The last sweep write is still on its way to the bank when the sweep ends
    repeat (3) @(posedge clk);
    for (int a = 0; a < POOL_WORDS; a++) begin
      logic [38:0] code = ram_peek(f / 4, (f % 4) * POOL_WORDS + a);
      if (code !== 39'd0) begin
        fail($sformatf("pool %0d word %0d is %h after zeroize", f, a, code));
        break;
      end
    end
    checks++;
  endtask

  task automatic reset_dut();
    rst_n = 0;
    source_on = 0;
    cnd_pool_valid = 0;
    model_on = 0;
    repeat (3) @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1;
    model_on = 1;
  endtask

  // READERS
  // A reader drains its pool with the largest take whenever it is not empty
  bit reader_on[NFUNC];

  task automatic reader(int f);
    int granted;
    forever begin
      @(posedge clk);
      if (reader_on[f] && rst_n && pool_hrt_nonempty[f]) hrt_take(f, 15, granted);
    end
  endtask

  // DRR REFERENCE
  // Returns the function a digest goes to when every function in the set is
  // eligible. The policy is the rule for an ineligible function's deficit:
  // 0 clears it, 1 keeps it whole, 2 caps it at one grant.
  int drr_deficit[3][NFUNC];
  int drr_next[3];

  function automatic int drr_pick(int policy, bit eligible[NFUNC]);
    bit any = 0;
    for (int f = 0; f < NFUNC; f++) begin
      any |= eligible[f];
      if (!eligible[f]) begin
        if (policy == 0) drr_deficit[policy][f] = 0;
        else if (policy == 2 && drr_deficit[policy][f] > 32) drr_deficit[policy][f] = 32;
      end
    end
    if (!any) return -1;
    forever begin
      for (int i = 0; i < NFUNC; i++) begin
        int f = (drr_next[policy] + i) % NFUNC;
        if (eligible[f] && drr_deficit[policy][f] >= 32) begin
          drr_deficit[policy][f] -= 32;
          drr_next[policy] = (f + 1) % NFUNC;
          return f;
        end
      end
      for (int f = 0; f < NFUNC; f++) if (eligible[f]) drr_deficit[policy][f] += 4 * weight[f];
    end
  endfunction

  // TESTS
  string test_name;

  task automatic test_drr();
    bit eligible[NFUNC];
    int active[$];
    int total;
    logic [31:0] data;
    active = '{1, 2, 5, 9, 14, 20, 27, 32};
    // Cap range clamps at both ends, and the weight as well
    set_cfg(3, 0, 1);
    reg_expect(0, POOL_CFG + 12, 32'h0000_0201, "POOL_CFG with weight 0 and cap 1");
    set_cfg(3, 15, 100);
    reg_expect(0, POOL_CFG + 12, 32'h0000_4008, "POOL_CFG with weight 15 and cap 100");
    set_cfg(3, 8, 64);
    foreach (active[i]) begin
      set_cfg(active[i], 1 + i, 64);
      eligible[active[i]] = 1;
      hrt_pool_wait[active[i]] = 1;
      reader_on[active[i]] = 1;
    end
    for (int i = 0; i < 2; i++) begin
      drr_deficit[i] = '{default: 0};
      drr_next[i] = 0;
    end
    drr_order.delete();
    source_on = 1;
    wait (drr_order.size() >= 360);
    source_on = 0;
    foreach (drr_order[i]) begin
      int want = drr_pick(1, eligible);
      checks++;
      if (drr_order[i] != want) begin
        fail($sformatf("digest %0d went to pool %0d, weighted DRR picks %0d", i, drr_order[i], want
             ));
        break;
      end
    end
    foreach (active[i]) total += weight[active[i]];
    foreach (active[i]) begin
      int  f = active[i];
      real share = real'(digests_to[f]) / drr_order.size();
      real want = real'(weight[f]) / total;
      $display("pool %2d weight %0d: %0d digests, share %.3f, weighted share %.3f", f, weight[f],
               digests_to[f], share, want);
      checks++;
      if (share < want * 0.9 - 0.01 || share > want * 1.1 + 0.01)
        fail($sformatf("pool %0d share %.3f is off its weighted share %.3f", f, share, want));
    end
    repeat (200) @(posedge clk);
    foreach (active[i]) reader_on[active[i]] = 0;
    drain_streams();

    // Pools fill to their caps and no further
    hrt_pool_wait = '0;
    set_cfg(1, 8, 2);
    set_cfg(2, 8, 3);
    set_cfg(5, 8, 5);
    hrt_pool_wait[1] = 1;
    hrt_pool_wait[2] = 1;
    hrt_pool_wait[5] = 1;
    source_on = 1;
    wait_level(1, 16, 20000);
    wait_level(2, 24, 20000);
    wait_level(5, 40, 20000);
    repeat (400) @(posedge clk);
    source_on = 0;
    repeat (100) @(posedge clk);
    check_levels();
    hrt_pool_wait = '0;
  endtask

  task automatic test_cap_b2b();
    // Digests with no gap at one pool sitting at a small cap
    int granted;
    gap_min = 0;
    gap_max = 0;
    set_cfg(7, 8, 2);
    hrt_pool_wait[7] = 1;
    source_on = 1;
    wait_level(7, 16, 5000);
    repeat (300) @(posedge clk);
    reg_expect(7, FN_LEVEL, 16, "FN_LEVEL at cap 2");
    for (int round = 0; round < 40; round++) begin
      hrt_take(7, $urandom_range(15, 1), granted);
      repeat ($urandom_range(6, 0)) @(posedge clk);
    end
    source_on = 0;
    repeat (200) @(posedge clk);
    check_levels();
    hrt_pool_wait[7] = 0;
    drain_streams();
  endtask

  task automatic test_wait_refill();
    // The reader polls the empty pool every cycle while the refill writes
    int granted;
    int got = 0;
    hrt_pool_wait[12] = 1;
    gap_min = 50;
    gap_max = 300;
    source_on = 1;
    while (got < 200) begin
      hrt_take(12, $urandom_range(15, 1), granted);
      got += granted;
    end
    source_on = 0;
    hrt_pool_wait[12] = 0;
    repeat (200) @(posedge clk);
    drain_streams();
  endtask

  task automatic test_zero_race();
    int granted;
    bit ok;
    for (int trial = 0; trial < 6; trial++) begin
      int f = (trial % 2) ? 21 : 4;
      // Fill, start a long stream, then zeroize while it and a refill run
      hrt_pool_wait[f] = 1;
      gap_min = 0;
      gap_max = 20;
      source_on = 1;
      wait_level(f, 40, 20000);
      hrt_pool_wait[f] = 0;
      dma_take(f, ok);
      hrt_take(f, 15, granted);
      repeat ($urandom_range(8, 0)) @(posedge clk);
      zeroize(f, trial == 5, 20000);
      source_on = 0;
      repeat (50) @(posedge clk);
      drain_streams();
      reg_expect(f, FN_LEVEL, 0, "FN_LEVEL after zeroize");
      hrt_take(f, 15, granted);
      checks++;
      if (granted != 0) fail("read after zeroize got words");
      check_swept(f);
      // The pool must refill normally afterwards
      hrt_pool_wait[f] = 1;
      source_on = 1;
      wait_level(f, 16, 20000);
      source_on = 0;
      hrt_pool_wait[f] = 0;
      repeat (100) @(posedge clk);
      while (pool_q[f].size() > 0) hrt_take(f, 15, granted);
      drain_streams();
    end
  endtask

  task automatic test_ecc();
    int granted;
    int f = 17;
    hrt_pool_wait[f] = 1;
    source_on = 1;
    wait_level(f, 48, 20000);
    hrt_pool_wait[f] = 0;
    source_on = 0;
    repeat (100) @(posedge clk);
    // The next word a held read takes has a double error
    corrupt(f, 0, 2);
    corrupt(f, 3, 1);
    corrupt(f, 9, 2);
    corrupt(f, 20, 1);
    corrupt(f, 33, 2);
    hrt_take(f, 1, granted);
    repeat (20) @(posedge clk);
    checks++;
    if (ded_seen[f] != 1) fail($sformatf("first double error reported %0d times", ded_seen[f]));
    while (pool_q[f].size() >= 16) begin
      bit ok;
      hrt_take(f, 15, granted);
      dma_take(f, ok);
    end
    while (pool_q[f].size() > 0) hrt_take(f, 15, granted);
    drain_streams();
    checks++;
    if (ded_seen[f] != ded_flips)
      fail($sformatf("%0d double errors reported, %0d injected", ded_seen[f], ded_flips));
    if (bad_words.size() != 0) fail("double-error words never read");
    reg_expect(f, FN_DED, ded_flips, "FN_DED");
    reg_expect(0, POOL_DED, ded_flips, "POOL_DED");
    reg_expect(0, POOL_SEC, sec_flips, "POOL_SEC");
    reg_expect(f, FN_WORDS, granted_to[f], "FN_WORDS");
  endtask

  task automatic test_starve();
    // Four saturating pools and one that reads one window at a time
    bit eligible[NFUNC];
    int blocks[2];
    int slow = 30;
    int slow_words;
    foreach (drr_deficit[i]) begin
      drr_deficit[i] = '{default: 0};
      drr_next[i] = 0;
    end
    for (int f = 1; f <= 4; f++) begin
      set_cfg(f, 8, 64);
      eligible[f] = 1;
      hrt_pool_wait[f] = 1;
      reader_on[f] = 1;
    end
    set_cfg(slow, 1, 64);
    gap_min   = 200;
    gap_max   = 300;
    source_on = 1;
    fork
      begin : slow_guest
        forever begin
          int granted;
          int held = 0;
          activate(slow);
          hrt_pool_wait[slow] = 1;
          while (held < 1536 && !pool_hrt_nonempty[slow]) begin
            @(posedge clk);
            held++;
          end
          hrt_pool_wait[slow] = 0;
          if (pool_hrt_nonempty[slow]) begin
            hrt_take(slow, 15, granted);
            slow_words += granted;
          end
          repeat (600) @(posedge clk);
        end
      end
      begin : model
        forever begin
          @(posedge clk);
          if (cnd_pool_valid && pool_cnd_ready) begin
            eligible[slow] = hrt_pool_wait[slow];
            for (int p = 0; p < 2; p++) if (drr_pick(p, eligible) == slow) blocks[p]++;
          end
        end
      end
      repeat (60000) @(posedge clk);
    join_any
    disable fork;
    source_on = 0;
    hrt_pool_wait[slow] = 0;
    $display("slow reader: %0d words; reference blocks with deficit cleared at idle %0d, kept %0d",
             slow_words, blocks[0], blocks[1]);
    checks++;
    if (blocks[0] != 0) fail("reference DRR without the fix did not starve the slow reader");
    if (blocks[1] == 0) fail("reference DRR with the fix starved the slow reader");
    if (slow_words == 0) fail("slow reader never got a word");
    for (int f = 1; f <= 4; f++) reader_on[f] = 0;
    hrt_pool_wait = '0;
    repeat (300) @(posedge clk);
    drain_streams();
  endtask

  task automatic test_lapse();
    // Short activity lapses between digests, aimed at functions carrying more than a grant
    bit eligible[NFUNC];
    int active[$];
    int blocks[3][NFUNC];
    int checked = 0;
    int carried = 0;
    int lost = 0;
    active = '{1, 2, 3, 4, 5, 6, 7, 8};
    foreach (drr_deficit[i]) begin
      drr_deficit[i] = '{default: 0};
      drr_next[i] = 0;
    end
    foreach (active[i]) begin
      int f = active[i];
      set_cfg(f, 1 + f % 8, 64);
      eligible[f] = 1;
      hrt_pool_wait[f] = 1;
      reader_on[f] = 1;
    end
    drr_order.delete();

    for (int phase = 0; phase < 80; phase++) begin
      int target = drr_order.size() + $urandom_range(6, 1);
      int lapsed = -1;
      int most = 32;

      // Digests while every function is eligible
      source_on = 1;
      while (drr_order.size() < target) @(posedge clk);
      source_on = 0;
      while (drr_order.size() < digests_sent || cnd_pool_valid) @(posedge clk);
      repeat (10) @(posedge clk);

      while (checked < drr_order.size()) begin
        int want = drr_pick(1, eligible);
        int other = drr_pick(2, eligible);
        blocks[1][want]++;
        blocks[2][other]++;
        checks++;
        if (drr_order[checked] != want) begin
          fail($sformatf(
               "digest %0d went to pool %0d, weighted DRR with kept deficits picks %0d",
               checked,
               drr_order[checked],
               want
               ));
          break;
        end
        checked++;
      end
      if (errors != 0) break;

      // Lapse of the function with the most deficit, or of a random one
      foreach (active[i]) begin
        if (drr_deficit[1][active[i]] > most) begin
          most   = drr_deficit[1][active[i]];
          lapsed = active[i];
        end
      end
      if (lapsed < 0) lapsed = active[$urandom_range(active.size()-1, 0)];
      else begin
        carried++;
        lost += most - 32;
      end
      hrt_pool_wait[lapsed] = 0;
      repeat ($urandom_range(40, 2)) @(posedge clk);
      hrt_pool_wait[lapsed] = 1;
      if (drr_deficit[2][lapsed] > 32) drr_deficit[2][lapsed] = 32;
      repeat (5) @(posedge clk);
    end

    $display(
        "lapse: %0d digests checked, %0d lapses with a deficit above one grant, %0d bytes kept",
        checked, carried, lost);
    foreach (active[i]) begin
      int f = active[i];
      $display("pool %0d weight %0d: %0d digests, reference with deficit capped at a grant %0d", f,
               weight[f], blocks[1][f], blocks[2][f]);
    end
    checks++;
    if (carried < 20) fail($sformatf("only %0d lapses hit a deficit above one grant", carried));
    foreach (active[i]) reader_on[active[i]] = 0;
    repeat (300) @(posedge clk);
    hrt_pool_wait = '0;
    drain_streams();
  endtask

  task automatic test_ring_cap();
    for (int c = 2; c <= 3; c++) begin
      int f = 8 + c;
      int granted;
      bit ok = 0;
      int tries = 0;
      set_cfg(f, 8, c);
      dma_pool_ring_on[f] = 1;
      source_on = 1;
      wait_level(f, 16, 20000);
      repeat (400) @(posedge clk);
      while (pool_q[f].size() >= 16) dma_take(f, ok);
      wait_level(f, 16, 20000);
      // One word taken by a 2-DW read leaves 15, and the ring must still get 16
      hrt_take(f, 1, granted);
      do begin
        repeat (20) @(posedge clk);
        dma_take(f, ok);
        tries++;
      end while (!ok && tries < 500);
      checks++;
      if (!ok) fail($sformatf("ring on pool %0d at cap %0d never got 16 words", f, c));
      source_on = 0;
      repeat (300) @(posedge clk);
      checks++;
      if (pool_q[f].size() > 32) fail("ring pool above 4 blocks");
      dma_pool_ring_on[f] = 0;
      while (pool_q[f].size() > 0) hrt_take(f, 15, granted);
      drain_streams();
    end
  endtask

  // SEED PORT
  // Words of a granted seed take leave the word model in pool order, and the
  // answer must carry the first 12 of them, word 4k in bits 127:96 of beat k.
  localparam int SEED_DEADLINE = 1536;
  localparam logic [1:0] SEED_OK = 2'd0;
  localparam logic [1:0] SEED_EMPTY = 2'd1;
  localparam logic [1:0] SEED_UNHEALTHY = 2'd2;
  localparam logic [1:0] SEED_RESET = 2'd3;

  int unsigned seed_taken[$];  // words of the take in flight
  bit seed_take_bad;
  int seed_takes[NFUNC];
  int seeds_ok[NFUNC];
  bit seed_gen[64];
  int seed_beats;

  // Answers by function and generation bit
  bit seed_seen[int];
  bit [1:0] seed_status[int];
  longint seed_cycle[int];

  always @(posedge clk) begin
    if (rst_n && model_on && dut.seed_gnt_valid && dut.seed_gnt_ok) begin
      automatic int f = dut.seed_take_func;
      checks++;
      if (pool_q[f].size() < 16 || zeroizing[f])
        fail($sformatf("seed granted on pool %0d with level %0d", f, pool_q[f].size()));
      seed_taken.delete();
      seed_take_bad = 0;
      for (int i = 0; i < 16 && pool_q[f].size() > 0; i++) begin
        automatic int unsigned w = pool_q[f].pop_front();
        automatic int at = -1;
        foreach (bad_words[j]) if (bad_words[j] == w) at = j;
        if (at >= 0) begin
          seed_take_bad = 1;
          bad_words.delete(at);
        end
        seed_taken.push_back(w);
      end
      seed_takes[f]++;
      granted_to[f] += 16;
    end
  end

  // Answer beats, checked against the words of the last take
  always @(posedge clk) begin
    if (rst_n && model_on && seed_rsp_valid && seed_rsp_ready) begin
      seed_beats++;
      if (seed_rsp_status == SEED_OK) begin
        for (int j = 0; j < 4; j++) begin
          automatic int unsigned want = seed_taken.size() > 4 * (seed_beats - 1) + j ?
              seed_taken[4*(seed_beats-1)+j] : 0;
          checks++;
          if (seed_rsp_data[127-32*j-:32] !== want)
            fail($sformatf("seed beat %0d word %0d is %h, pool word %h", seed_beats - 1, j,
                           seed_rsp_data[127-32*j-:32], want));
        end
      end
      if (seed_rsp_last) begin
        automatic int key = 2 * seed_rsp_instance + seed_rsp_gen;
        checks++;
        if (seed_rsp_status == SEED_OK && seed_beats != 3)
          fail($sformatf("OK seed answer of %0d beats", seed_beats));
        if (seed_rsp_status != SEED_OK && (seed_beats != 1 || seed_rsp_data != 0))
          fail($sformatf("seed answer %0d of %0d beats, data %h", seed_rsp_status, seed_beats,
                         seed_rsp_data));
        if (seed_rsp_status == SEED_OK && seed_take_bad) fail("OK seed over a double error");
        if (seed_rsp_status == SEED_OK) seeds_ok[seed_rsp_instance]++;
        seed_seen[key] = 1;
        seed_status[key] = seed_rsp_status;
        seed_cycle[key] = cycle;
        seed_beats = 0;
      end
    end
  end

  // Sends one request, with the generation bit flipped, and returns its answer
  semaphore seed_lock = new(1);

  task automatic seed_request(int f, int timeout, output bit [1:0] status,
                              output longint latency);
    longint taken;
    int key;
    seed_lock.get();
    @(negedge clk);
    seed_gen[f] = !seed_gen[f];
    key = 2 * f + seed_gen[f];
    seed_seen[key] = 0;
    seed_req_valid = 1;
    seed_req_instance = f;
    seed_req_gen = seed_gen[f];
    do @(posedge clk); while (!seed_req_ready);
    taken = cycle;
    @(negedge clk);
    seed_req_valid = 0;
    seed_lock.put();
    while (!seed_seen[key] && cycle < taken + timeout) @(posedge clk);
    checks++;
    if (!seed_seen[key])
      fail($sformatf("seed request of pool %0d not answered in %0d cycles", f, timeout));
    status  = seed_status[key];
    latency = seed_cycle[key] - taken;
  endtask

  task automatic expect_seed(int f, bit [1:0] want, int low, int high, string what);
    bit [1:0] status;
    longint latency;
    seed_request(f, 2200, status, latency);
    checks++;
    if (status != want || latency < low || latency > high)
      fail($sformatf("%s: pool %0d answered %0d after %0d cycles, expected %0d in %0d to %0d",
                     what, f, status, latency, want, low, high));
    else $display("seed: %s: answer %0d after %0d cycles", what, status, latency);
  endtask

  task automatic test_seed();
    bit [1:0] status;
    longint latency;
    int f;

    // A seed draws refill to an idle pool and takes the first 16 words
    source_on = 1;
    expect_seed(3, SEED_OK, 1, 1500, "seed on an idle pool");
    expect_seed(3, SEED_OK, 1, 1500, "second seed of the pool");
    source_on = 0;

    // Held-read claim: no seed while it is up
    f = 6;
    hrt_pool_wait[f] = 1;
    source_on = 1;
    wait_level(f, 24, 20000);
    source_on = 0;
    hrt_pool_wait[f] = 0;
    repeat (50) @(posedge clk);
    claim_extra[f] = 1;
    fork
      expect_seed(f, SEED_OK, 400, 1500, "seed behind a held-read claim");
      begin
        repeat (400) @(posedge clk);
        claim_extra[f] = 0;
      end
    join

    // A second request while one is held is EMPTY at once, and the held one
    // is EMPTY at its deadline with no refill
    f = 7;
    fork
      expect_seed(f, SEED_EMPTY, SEED_DEADLINE, 1600, "held request with no refill");
      begin
        repeat (20) @(posedge clk);
        expect_seed(f, SEED_EMPTY, 1, 10, "second request while one is held");
      end
    join

    // The seed-wanted flag left by the EMPTY fills the pool to 16 words and
    // no further
    source_on = 1;
    wait_level(f, 16, 20000);
    repeat (2000) @(posedge clk);
    source_on = 0;
    repeat (50) @(posedge clk);
    checks++;
    if (pool_q[f].size() > 32)
      fail($sformatf("pool %0d filled to %0d words by its seed-wanted flag", f, pool_q[f].size()));
    expect_seed(f, SEED_OK, 1, 40, "retry on a pool the flag filled");

    // FLR of a waiting request, and a request during the FLR. A held-read
    // claim keeps the request waiting, whatever digests are still on their way.
    f = 9;
    claim_extra[f] = 1;
    fork
      expect_seed(f, SEED_RESET, 100, 120, "waiting request at an FLR");
      begin
        repeat (100) @(posedge clk);
        ctl_flr_busy[f] = 1;
        zeroizing[f] = 1;
        pool_q[f].delete();
        seeds_ok[f] = 0;
        seed_takes[f] = 0;
        granted_to[f] = 0;
      end
    join
    claim_extra[f] = 0;
    expect_seed(f, SEED_RESET, 1, 10, "request during an FLR");
    while (!pool_flr_done[f]) @(posedge clk);
    ctl_flr_busy[f] = 0;
    zeroizing[f] = 0;
    write_addr[f] = 0;
    repeat (5) @(posedge clk);

    // A double error in the take fails the seed and delivers nothing
    f = 11;
    hrt_pool_wait[f] = 1;
    source_on = 1;
    wait_level(f, 24, 20000);
    source_on = 0;
    hrt_pool_wait[f] = 0;
    repeat (50) @(posedge clk);
    corrupt(f, 5, 2);
    expect_seed(f, SEED_EMPTY, 1, 100, "seed over a double error");
    checks++;
    if (ded_seen[f] != 1) fail($sformatf("double error in a seed reported %0d times", ded_seen[f]));
    if (bad_words.size() != 0) fail("double-error word of the seed never read");

    // No healthy source
    sfe_src_state = 8'hFE;
    expect_seed(12, SEED_UNHEALTHY, 1, 10, "request with no healthy source");
    sfe_src_state = 8'h55;
    expect_seed(40, SEED_RESET, 1, 10, "instance above 32");

    repeat (20) @(posedge clk);
    foreach (seed_takes[g]) begin
      if (seed_takes[g] == 0) continue;
      reg_expect(g, FN_SEEDS, seeds_ok[g], "FN_SEEDS");
      reg_expect(g, FN_WORDS, granted_to[g], "FN_WORDS");
    end
  endtask

  // REFUSALS WAITING FOR THE PORT
  // Every request taken is judged here by the rules of the seed port. Once a
  // refused request is taken, seed_req_ready must stay low up to and
  // including the cycle in which the port takes its beat.
  bit intake_watch;
  bit intake_held[NFUNC];
  bit intake_held_gen[NFUNC];
  longint intake_held_cycle[NFUNC];
  bit [1:0] intake_done_status[NFUNC];  // answer of the last held request
  longint intake_done_latency[NFUNC];
  int refused_func[$];  // refused requests not yet answered, oldest first
  bit refused_gen[$];
  bit [1:0] refused_status[$];
  int refused_taken;
  int refused_stalls;  // cycles in which a refusal beat waited for seed_rsp_ready

  function automatic bit any_source_healthy();
    for (int s = 0; s < 4; s++) if (sfe_src_state[2*s+:2] == 2'd1) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && intake_watch) begin
      if (refused_func.size() != 0) begin
        checks++;
        if (seed_req_ready)
          fail($sformatf("seed_req_ready high while the refusal of pool %0d waits",
                         refused_func[0]));
        if (seed_rsp_valid && !seed_rsp_ready && seed_rsp_instance == refused_func[0] &&
            seed_rsp_status != SEED_OK)
          refused_stalls++;
      end

      // Answers
      if (seed_rsp_valid && seed_rsp_ready && seed_rsp_last) begin
        automatic int f = seed_rsp_instance;
        checks++;
        if (refused_func.size() != 0 && refused_func[0] == f) begin
          if (seed_rsp_status != refused_status[0] || seed_rsp_gen != refused_gen[0])
            fail($sformatf("refusal of pool %0d is status %0d gen %0d, expected %0d gen %0d", f,
                           seed_rsp_status, seed_rsp_gen, refused_status[0], refused_gen[0]));
          void'(refused_func.pop_front());
          void'(refused_gen.pop_front());
          void'(refused_status.pop_front());
        end else if (f < NFUNC && intake_held[f]) begin
          if (seed_rsp_gen != intake_held_gen[f])
            fail($sformatf("held request of pool %0d answered with gen %0d", f, seed_rsp_gen));
          intake_held[f] = 0;
          intake_done_status[f] = seed_rsp_status;
          intake_done_latency[f] = cycle - intake_held_cycle[f];
        end else begin
          fail($sformatf("answer %0d of pool %0d with no request open", seed_rsp_status, f));
        end
      end

      // Requests, judged in the order of the rules
      if (seed_req_valid && seed_req_ready) begin
        automatic int f = seed_req_instance;
        automatic bit [1:0] status = SEED_OK;
        if (f >= NFUNC || ctl_flr_busy[f]) status = SEED_RESET;
        else if (intake_held[f]) status = SEED_EMPTY;
        else if (!any_source_healthy()) status = SEED_UNHEALTHY;
        if (status == SEED_OK) begin
          intake_held[f] = 1;
          intake_held_gen[f] = seed_req_gen;
          intake_held_cycle[f] = cycle;
        end else begin
          refused_func.push_back(f);
          refused_gen.push_back(seed_req_gen);
          refused_status.push_back(status);
          refused_taken++;
        end
      end
    end
  end

  // Sends one request and returns once it is taken
  task automatic seed_send(int f);
    @(negedge clk);
    seed_gen[f] = !seed_gen[f];
    seed_req_valid = 1;
    seed_req_instance = f;
    seed_req_gen = seed_gen[f];
    do @(posedge clk); while (!seed_req_ready);
    @(negedge clk);
    seed_req_valid = 0;
  endtask

  // Offers requests of one function back to back for a number of cycles
  task automatic seed_offer(int f, int cycles);
    @(negedge clk);
    seed_gen[f] = !seed_gen[f];
    seed_req_valid = 1;
    seed_req_instance = f;
    seed_req_gen = seed_gen[f];
    repeat (cycles) begin
      @(posedge clk);
      if (seed_req_ready) begin
        @(negedge clk);
        seed_gen[f] = !seed_gen[f];
        seed_req_gen = seed_gen[f];
      end else begin
        @(negedge clk);
      end
    end
    seed_req_valid = 0;
  endtask

  task automatic wait_held(int f, int timeout);
    int waited = 0;
    while (intake_held[f] && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (intake_held[f]) fail($sformatf("held request of pool %0d not answered", f));
  endtask

  // Stalls the port, offers requests of f back to back, and frees the port
  // after 10 cycles, inside the 16 cycles a refusal may take
  task automatic refusals_on_stalled_port(int f, string what);
    int taken_before = refused_taken;
    int stalls = refused_stalls;
    @(negedge clk);
    seed_rsp_ready = 0;
    fork
      seed_offer(f, 30);
      begin
        repeat (10) @(negedge clk);
        checks++;
        if (refused_taken - taken_before != 1)
          fail($sformatf("%s: %0d requests taken on a stalled port, expected 1", what,
                         refused_taken - taken_before));
        seed_rsp_ready = 1;
      end
    join
    repeat (10) @(posedge clk);
    checks += 3;
    if (refused_stalls == stalls) fail($sformatf("%s: no refusal waited on the port", what));
    if (refused_taken - taken_before < 2)
      fail($sformatf("%s: intake did not reopen after the refusal", what));
    if (refused_func.size() != 0) fail($sformatf("%s: refusals not answered", what));
    $display("seed_refusal_wait: %s: %0d refusals", what, refused_taken - taken_before);
  endtask

  task automatic test_seed_refusal_wait();
    int a = 5;
    int b = 8;
    int taken_before;

    // Two seeds' worth of words in pool b and none in pool a
    hrt_pool_wait[b] = 1;
    source_on = 1;
    wait_level(b, 32, 20000);
    source_on = 0;
    hrt_pool_wait[b] = 0;
    repeat (50) @(posedge clk);
    intake_watch = 1;

    // A request of a is held on its empty pool, so every further request of
    // a is refused EMPTY
    seed_send(a);
    repeat (5) @(posedge clk);
    refusals_on_stalled_port(a, "EMPTY, seed_rsp_ready low");

    // The refusal waits behind the three beats of an OK answer of b. In the
    // first pass the port stalls again once the OK answer has gone.
    for (int pass = 0; pass < 2; pass++) begin
      seed_send(b);
      @(negedge clk);
      seed_rsp_ready = 0;
      do @(posedge clk); while (!(seed_rsp_valid && seed_rsp_instance == b));
      taken_before = refused_taken;
      fork
        seed_offer(a, 30);
        begin
          repeat (4) @(negedge clk);
          seed_rsp_ready = 1;
          repeat (3) @(negedge clk);
          if (pass == 0) begin
            seed_rsp_ready = 0;
            repeat (4) @(negedge clk);
            seed_rsp_ready = 1;
          end
          checks++;
          if (refused_taken - taken_before != 1)
            fail($sformatf("pass %0d: %0d requests taken before the refusal left, expected 1",
                           pass, refused_taken - taken_before));
        end
      join
      repeat (10) @(posedge clk);
      wait_held(b, 100);
      checks += 2;
      if (intake_done_status[b] != SEED_OK)
        fail($sformatf("pass %0d: seed of pool %0d answered %0d", pass, b, intake_done_status[b]));
      if (refused_func.size() != 0) fail($sformatf("pass %0d: refusals not answered", pass));
      $display("seed_refusal_wait: behind an OK answer, pass %0d: %0d refusals", pass,
               refused_taken - taken_before);
    end

    // The held request ends EMPTY at its deadline
    wait_held(a, 2000);
    checks++;
    if (intake_done_status[a] != SEED_EMPTY || intake_done_latency[a] < SEED_DEADLINE ||
        intake_done_latency[a] > 2000)
      fail($sformatf("held request of pool %0d answered %0d after %0d cycles", a,
                     intake_done_status[a], intake_done_latency[a]));

    // The other refusals
    sfe_src_state = 8'hFE;
    repeat (3) @(posedge clk);
    refusals_on_stalled_port(12, "UNHEALTHY");
    sfe_src_state = 8'h55;
    repeat (3) @(posedge clk);
    refusals_on_stalled_port(40, "RESET, instance 40");
    ctl_flr_busy[9] = 1;
    zeroizing[9] = 1;
    pool_q[9].delete();
    refusals_on_stalled_port(9, "RESET, function in FLR");
    while (!pool_flr_done[9]) @(posedge clk);
    ctl_flr_busy[9] = 0;
    zeroizing[9] = 0;
    write_addr[9] = 0;

    repeat (20) @(posedge clk);
    reg_expect(b, FN_SEEDS, seeds_ok[b], "FN_SEEDS");
    checks++;
    if (seeds_ok[b] != 2) fail($sformatf("pool %0d gave %0d seeds, expected 2", b, seeds_ok[b]));
  endtask

  // HELD ANSWER WAITING FOR THE PORT
  // Requests of one function are judged here by the rules of the seed port.
  // A held request stays held until the last beat of its answer is taken, so
  // every request taken while that answer waits for the port is refused.
  int watch_func = -1;
  bit held_open;
  bit held_gen;
  longint held_cycle;
  longint held_latency;
  bit held_shown;  // the held answer is on the port
  int held_answers;
  bit [1:0] held_status;
  int held_stalls;  // cycles the held answer waited for seed_rsp_ready
  bit refusal_gen[$];  // refusals not yet answered, oldest first
  bit [1:0] refusal_status[$];
  bit ready_reported;  // once for each refusal
  int open_count;  // requests taken and not yet answered in full
  int open_most;
  int taken_waiting;  // requests taken while the held answer was on the port

  always @(posedge clk) begin
    if (rst_n && watch_func >= 0) begin
      automatic int f = watch_func;

      // Intake closed behind a refusal
      if (refusal_gen.size() != 0) begin
        checks++;
        if (seed_req_ready && !ready_reported) begin
          fail($sformatf("seed_req_ready high while a refusal of pool %0d waits", f));
          ready_reported = 1;
        end
      end

      if (seed_rsp_valid && seed_rsp_instance == f && held_open && seed_rsp_gen == held_gen) begin
        held_shown = 1;
        if (!seed_rsp_ready) held_stalls++;
      end

      // Answers
      if (seed_rsp_valid && seed_rsp_ready && seed_rsp_last && seed_rsp_instance == f) begin
        checks++;
        open_count--;
        if (held_open && seed_rsp_gen == held_gen) begin
          held_open = 0;
          held_shown = 0;
          held_answers++;
          held_status = seed_rsp_status;
          held_latency = cycle - held_cycle;
          if (seed_rsp_status == SEED_EMPTY && held_latency < SEED_DEADLINE)
            fail($sformatf("held request of pool %0d answered EMPTY after %0d cycles",
                           f, held_latency));
          else if (seed_rsp_status != SEED_OK && seed_rsp_status != SEED_EMPTY)
            fail($sformatf("held request of pool %0d answered %0d", f, seed_rsp_status));
        end else if (refusal_gen.size() != 0 && seed_rsp_gen == refusal_gen[0]) begin
          if (seed_rsp_status != refusal_status[0])
            fail($sformatf("refusal of pool %0d is status %0d, expected %0d", f, seed_rsp_status,
                           refusal_status[0]));
          void'(refusal_gen.pop_front());
          void'(refusal_status.pop_front());
          ready_reported = 0;
        end else begin
          fail($sformatf("answer %0d with gen %0d of pool %0d matches no open request",
                         seed_rsp_status, seed_rsp_gen, f));
        end
      end

      // Requests
      if (seed_req_valid && seed_req_ready && seed_req_instance == f) begin
        automatic bit [1:0] status = SEED_OK;
        if (ctl_flr_busy[f]) status = SEED_RESET;
        else if (held_open) status = SEED_EMPTY;
        else if (!any_source_healthy()) status = SEED_UNHEALTHY;
        if (held_shown) taken_waiting++;
        open_count++;
        if (open_count > open_most) open_most = open_count;
        checks++;
        if (open_count > 2) fail($sformatf("pool %0d has %0d seed requests open", f, open_count));
        if (status == SEED_OK) begin
          held_open = 1;
          held_gen = seed_req_gen;
          held_cycle = cycle;
        end else begin
          refusal_gen.push_back(seed_req_gen);
          refusal_status.push_back(status);
          ready_reported = 0;
        end
      end
    end
  end

  // Offers requests of f back to back. A request presented while one of f is
  // held carries the other generation bit, so that its refusal cannot be
  // taken for the held request's answer.
  task automatic offer_back_to_back(int f, int cycles);
    bit taken = 1;
    @(negedge clk);
    seed_req_valid = 1;
    seed_req_instance = f;
    repeat (cycles) begin
      if (taken) begin
        seed_gen[f] = held_open ? !held_gen : !seed_gen[f];
        seed_req_gen = seed_gen[f];
      end
      @(posedge clk);
      taken = seed_req_ready;
      @(negedge clk);
    end
    seed_req_valid = 0;
  endtask

  // With the held answer of f on the stalled port, offers requests of f and
  // drives seed_rsp_ready by the pattern, one value a cycle, then leaves the
  // port ready. Patterns are kept short because the pool checker expects the
  // first refusal to leave within 16 cycles of its request.
  task automatic offer_while_held(int f, bit [1:0] want, bit ready_pattern[$], string what);
    int answers = held_answers;
    taken_waiting = 0;
    held_stalls = 0;
    open_most = open_count;
    fork
      offer_back_to_back(f, ready_pattern.size() + 24);
      foreach (ready_pattern[i]) begin
        @(negedge clk);
        seed_rsp_ready = ready_pattern[i];
      end
    join
    seed_rsp_ready = 1;
    repeat (10) @(posedge clk);

    checks += 6;
    if (held_stalls == 0) fail($sformatf("%s: the held answer never waited for the port", what));
    if (taken_waiting != 1)
      fail($sformatf("%s: %0d requests of pool %0d taken while its held answer waited, expected 1",
                     what, taken_waiting, f));
    if (open_most != 2)
      fail($sformatf("%s: at most %0d requests of pool %0d open, expected 2", what, open_most, f));
    if (held_answers != answers + 1 || held_status != want)
      fail($sformatf("%s: %0d answers to held requests of pool %0d, expected 1 of status %0d",
                     what, held_answers - answers, f, want));
    if (!held_open)
      fail($sformatf("%s: no request of pool %0d held after the answer left", what, f));
    if (refusal_gen.size() != 0)
      fail($sformatf("%s: refusals of pool %0d left unanswered: %0d", what, f, refusal_gen.size()));
    $display("seed_held_wait: %s: %0d stall cycles, %0d requests open at most", what, held_stalls,
             open_most);
  endtask

  // Waits until every request of f is answered, the one held after the
  // answer left with EMPTY at its deadline. The model then starts afresh, so
  // that a failing part does not spill into the next.
  task automatic held_deadline(int f, string what);
    bit waiting = held_open;
    int answers = held_answers;
    longint start = cycle;
    while (open_count != 0 && cycle < start + 2100) @(posedge clk);
    checks += 2;
    if (waiting &&
        (held_answers != answers + 1 || held_status != SEED_EMPTY || held_latency > 2000))
      fail($sformatf("%s: next held request of pool %0d answered %0d after %0d cycles", what, f,
                     held_status, held_latency));
    if (open_count != 0)
      fail($sformatf("%s: %0d requests of pool %0d never answered", what, open_count, f));
    else if (waiting)
      $display("seed_held_wait: %s: next held request answered %0d after %0d cycles", what,
               held_status, held_latency);

    held_open = 0;
    held_shown = 0;
    refusal_gen.delete();
    refusal_status.delete();
    ready_reported = 0;
    open_count = 0;
  endtask

  task automatic test_seed_held_wait();
    int a = 5;
    longint shown;
    bit stall_once[$];
    bit stall_between[$];
    stall_once = '{0, 0, 0, 0, 0, 0, 0, 0, 1};
    stall_between = '{0, 0, 0, 0, 1, 0, 0, 1, 0, 0, 1};
    watch_func = a;

    // Deadline EMPTY on an empty pool with the sources stopped
    @(negedge clk);
    seed_rsp_ready = 0;
    seed_send(a);
    while (!seed_rsp_valid && cycle < held_cycle + 2100) @(posedge clk);
    shown = cycle - held_cycle;
    checks++;
    if (!seed_rsp_valid || seed_rsp_instance != a || shown < SEED_DEADLINE || shown > 2000)
      fail($sformatf("deadline answer of pool %0d on the port after %0d cycles", a, shown));
    offer_while_held(a, SEED_EMPTY, stall_once, "deadline EMPTY");
    held_deadline(a, "deadline EMPTY");

    // OK answer of three beats on a pool of exactly 16 words
    race_fill(a, 16);
    @(negedge clk);
    seed_rsp_ready = 0;
    seed_send(a);
    while (!seed_rsp_valid && cycle < held_cycle + 200) @(posedge clk);
    checks++;
    if (!seed_rsp_valid || seed_rsp_instance != a || seed_rsp_status != SEED_OK)
      fail($sformatf("no OK answer of pool %0d on the port", a));
    offer_while_held(a, SEED_OK, stall_between, "OK answer");
    held_deadline(a, "OK answer");

    repeat (20) @(posedge clk);
    checks++;
    if (seeds_ok[a] != 1) fail($sformatf("pool %0d gave %0d seeds, expected 1", a, seeds_ok[a]));
    reg_expect(a, FN_SEEDS, 1, "FN_SEEDS");
  endtask

  // RING TAKE AGAINST A HELD-READ CLAIM
  // A modelled tracker decides to serve a 15-word read at every offset from
  // three cycles before to six cycles after a ring request, on the level it
  // registered a cycle earlier, and raises its claim a cycle after deciding.
  // The read must get every word that level promised, in both orders.
  logic [9:0] tracker_level_q;
  int race_func = 4;

  always @(posedge clk) tracker_level_q <= pool_hrt_level[race_func*10+:10];

  task automatic race_fill(int f, int words);
    int granted;
    @(negedge clk);
    hrt_pool_wait[f] = 1;
    source_on = 1;
    wait_level(f, words, 20000);
    @(negedge clk);
    source_on = 0;
    hrt_pool_wait[f] = 0;
    repeat (300) @(posedge clk);
    while (pool_q[f].size() > words) begin
      int extra = pool_q[f].size() - words;
      hrt_take(f, extra > 15 ? 15 : extra, granted);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic test_ring_race();
    int f = race_func;
    int ring_refused = 0;
    int ring_first = 0;
    int read_first = 0;
    for (int offset = -3; offset <= 6; offset++) begin
      int seen;
      int promised;
      int granted = -1;
      bit ok;
      bit ring_done = 0;
      bit read_done = 0;
      bit decided = 0;
      race_fill(f, 24);
      fork
        // ring engine
        begin
          repeat (3) @(posedge clk);
          @(negedge clk);
          dma_pool_req_valid = 1;
          dma_pool_req_func  = f;
          do @(posedge clk); while (!pool_dma_req_ready);
          @(negedge clk);
          dma_pool_req_valid = 0;
          while (!pool_dma_gnt_valid) @(posedge clk);
          ok = pool_dma_gnt_ok;
          ring_done = 1;
          if (!read_done) ring_first++;
        end
        // tracker
        begin
          repeat (3 + offset) @(posedge clk);
          #0.1 seen = tracker_level_q;
          promised = (seen < 15) ? seen : 15;
          decided  = 1;
          if (seen != 0) begin
            @(negedge clk);
            @(negedge clk);
            claim_extra[f]     = 1;
            hrt_pool_req_valid = 1;
            hrt_pool_req_func  = f;
            hrt_pool_req_words = 15;
            do @(posedge clk); while (!pool_hrt_req_ready);
            @(negedge clk);
            hrt_pool_req_valid = 0;
            while (!pool_hrt_gnt_valid) @(posedge clk);
            granted   = pool_hrt_gnt_words;
            read_done = 1;
            if (!ring_done) read_first++;
            repeat (2) @(posedge clk);
            @(negedge clk);
            claim_extra[f] = 0;
          end
        end
        // grants into the word model, in the order the pool made them
        begin
          while (!ring_done || !decided || (seen != 0 && !read_done)) begin
            @(posedge clk);
            if (pool_dma_gnt_valid && pool_dma_gnt_ok)
              for (int i = 0; i < 16; i++) begin
                dma_expect.push_back(pool_q[f].pop_front());
                dma_expect_func.push_back(f);
              end
            if (pool_hrt_gnt_valid)
              for (int i = 0; i < pool_hrt_gnt_words; i++) begin
                hrt_expect.push_back(pool_q[f].pop_front());
                hrt_expect_func.push_back(f);
              end
          end
        end
      join
      ring_refused += !ok;
      checks++;
      if (seen != 0 && granted < promised)
        fail($sformatf(
             "offset %0d: read promised %0d words got %0d (ring %s)",
             offset,
             promised,
             granted,
             ok ? "granted" : "refused"
             ));
      $display("ring_race: offset %0d, level seen %0d, read granted %0d, ring %s", offset, seen,
               granted, ok ? "granted" : "refused");
      drain_streams();
    end
    checks++;
    if (ring_refused == 0 || ring_refused == 10)
      fail($sformatf("ring refused at %0d of 10 offsets, so no race was run", ring_refused));
  endtask

  task automatic test_flr_pair();
    int f = 6;
    int other = 25;
    int waited = 0;
    int placed_before;
    dma_pool_ring_on[f] = 1;
    gap_min = 0;
    gap_max = 0;
    // Exactly one digest of the pair arrives
    @(negedge clk);
    cnd_pool_digest = new_digest();
    cnd_pool_valid  = 1;
    do @(posedge clk); while (!pool_cnd_ready);
    @(negedge clk);
    cnd_pool_valid = 0;
    wait_level(f, 8, 2000);
    repeat (50) @(posedge clk);
    checks++;
    if (dut.pending[f*10+:10] != 8)
      fail($sformatf("pending of ring pool %0d is %0d, not 8", f, dut.pending[f*10+:10]));
    ctl_flr_busy[f] = 1;
    zeroizing[f] = 1;
    pool_q[f].delete();
    while (!pool_flr_done[f] && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!pool_flr_done[f]) fail("FLR of a pool owed half a pair never finished");
    else $display("FLR with half a pair owed finished in %0d cycles", waited);
    check_swept(f);
    reg_expect(f, FN_LEVEL, 0, "FN_LEVEL in FLR");
    // The next digest goes elsewhere while the FLR holds
    placed_before = digests_to[other];
    hrt_pool_wait[other] = 1;
    @(negedge clk);
    cnd_pool_digest = new_digest();
    cnd_pool_valid  = 1;
    do @(posedge clk); while (!pool_cnd_ready);
    @(negedge clk);
    cnd_pool_valid = 0;
    wait_level(other, 8, 2000);
    checks++;
    if (digests_to[other] != placed_before + 1) fail("digest after FLR not placed");
    ctl_flr_busy[f] = 0;
    zeroizing[f] = 0;
    write_addr[f] = 0;
    @(posedge clk);
    @(posedge clk);
    checks++;
    if (pool_flr_done[f]) fail("pool_flr_done stays high after FLR ends");
    hrt_pool_wait[other] = 0;
    // A refill count left over from the cancelled half would hold the pool below its cap
    set_cfg(f, 8, 4);
    dma_pool_ring_on[f] = 1;
    source_on = 1;
    wait_level(f, 32, 20000);
    source_on = 0;
    dma_pool_ring_on[f] = 0;
  endtask

  task automatic test_reset();
    int granted;
    logic [31:0] data;
    bit hit;
    for (int f = 0; f < 6; f++) begin
      hrt_pool_wait[f] = 1;
      reader_on[f] = 1;
    end
    source_on = 1;
    repeat (3000) @(posedge clk);
    // Reset lands in the middle of refills and streams
    @(negedge clk);
    rst_n = 0;
    model_on = 0;
    source_on = 0;
    cnd_pool_valid = 0;
    for (int f = 0; f < NFUNC; f++) reader_on[f] = 0;
    repeat (2) @(negedge clk);
    checks++;
    if (pool_cnd_ready !== 0 && pool_cnd_ready !== 1) fail("pool_cnd_ready unknown in reset");
    if (pool_hrt_word_valid || pool_dma_word_valid || pool_hrt_gnt_valid || pool_rb_hit)
      fail("output valid during reset");
    model_reset();
    rst_n = 1;
    model_on = 1;
    // An access in the first cycle after reset
    rb_valid = 1;
    rb_write = 0;
    rb_func = 2;
    rb_addr = FN_LEVEL;
    hrt_pool_req_valid = 1;
    hrt_pool_req_func = 2;
    hrt_pool_req_words = 15;
    @(posedge clk);
    checks++;
    if (!pool_hrt_req_ready) fail("held read not taken in the first cycle after reset");
    @(negedge clk);
    rb_valid = 0;
    hrt_pool_req_valid = 0;
    checks++;
    if (!pool_rb_hit || pool_rb_rdata != 0) fail("FN_LEVEL read after reset");
    while (!pool_hrt_gnt_valid) @(posedge clk);
    if (pool_hrt_gnt_words != 0) fail("grant from a pool just reset");
    // Traffic resumes from an empty state
    for (int f = 0; f < 6; f++) reader_on[f] = 1;
    source_on = 1;
    wait (digests_to[0] + digests_to[1] + digests_to[2] + digests_to[3] +
          digests_to[4] + digests_to[5] >= 30);
    source_on = 0;
    repeat (300) @(posedge clk);
    for (int f = 0; f < 6; f++) reader_on[f] = 0;
    hrt_pool_wait = '0;
    repeat (100) @(posedge clk);
    drain_streams();
    reg_expect(0, POOL_SEC, 0, "POOL_SEC after reset");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "drr";
    model_reset();
    for (int f = 0; f < NFUNC; f++)
    fork
      automatic int g = f;
      reader(g);
    join_none
    reset_dut();
    repeat (5) @(posedge clk);
    case (test_name)
      "drr": test_drr();
      "cap_b2b": test_cap_b2b();
      "wait_refill": test_wait_refill();
      "zero_race": test_zero_race();
      "ecc": test_ecc();
      "starve": test_starve();
      "lapse": test_lapse();
      "ring_cap": test_ring_cap();
      "flr_pair": test_flr_pair();
      "ring_race": test_ring_race();
      "reset": test_reset();
      "seed": test_seed();
      "seed_refusal_wait": test_seed_refusal_wait();
      "seed_held_wait": test_seed_held_wait();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (20) @(posedge clk);
    $display("tb_pool %s: %0d checks, %0d digests sent, %0d errors", test_name, checks,
             digests_sent, errors);
    if (errors != 0) $fatal(1, "tb_pool %s failed", test_name);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, WATCHDOG);
  end

endmodule
