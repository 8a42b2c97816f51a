`timescale 1ns / 1ps

module tb_review;

  `include "harness.svh"

  localparam logic [15:0] WINDOW = 16'h1000;
  localparam logic [15:0] FN_LEVEL = 16'h0004;
  localparam logic [15:0] POOL_ZERO = 16'h4600;
  localparam logic [15:0] PF_RID = 16'h0100;
  localparam logic [15:0] HRT_CFG = 16'h4800;

  typedef struct {
    bit        done;
    bit [2:0]  status;
    int        len;
    bit [31:0] dw[16];
    longint    cycle;
  } cpl_t;

  string        test_name;
  longint       max_cycles;
  int           errors;
  int           checks;
  cpl_t         cpls       [256];
  bit     [7:0] next_tag;

  // WATCHDOG
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    wait (vif.cycle >= max_cycles);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, max_cycles);
  end

  function automatic void check(bit ok, string message);
    checks++;
    if (ok) return;
    errors++;
    $error("[%0d] %s", vif.cycle, message);
  endfunction

  bit       noise_on = 1'b1;
  bit [7:0] tx_order        [$];  // tags of completions as they leave

  // NOISE
  always @(posedge clk) begin
    vif.src_bit   <= 4'($urandom);
    vif.src_valid <= noise_on ? 4'hF : 4'h0;
  end

  // TX MONITOR
  initial begin
    bit [127:0] beats[$];
    forever begin
      @(posedge clk);
      if (vif.rst_n !== 1'b1 || !(vif.tx_valid && vif.tx_ready)) continue;
      if (vif.tx_sop) beats.delete();
      beats.push_back(vif.tx_data);
      if (vif.tx_eop) decode_tx(beats);
    end
  end

  function automatic void decode_tx(bit [127:0] beats[$]);
    bit [31:0] dw0 = beats[0][31:0];
    bit [31:0] dw1 = beats[0][63:32];
    bit [31:0] dw2 = beats[0][95:64];
    bit [7:0] tag;
    int len;
    if (dw0[28:24] != 5'b01010) return;
    tag = dw2[15:8];
    len = dw0[30] ? int'(dw0[9:0]) : 0;
    tx_order.push_back(tag);
    cpls[tag].done   = 1;
    cpls[tag].status = dw1[15:13];
    cpls[tag].len    = len;
    cpls[tag].cycle  = vif.cycle;
    for (int i = 0; i < len; i++) cpls[tag].dw[i] = beats[1+i/4][32*(i%4)+:32];
  endfunction

  // RX DRIVER
  // The bus goes idle on the falling edge after the last beat, unless another
  // send has started by then. Clearing it at the end of send would put two
  // non-blocking writes in one time step for back-to-back TLPs, and Verilator
  // keeps the wrong one.
  bit rx_idle_due;

  always @(negedge clk) begin
    if (rx_idle_due) begin
      vif.rx_valid <= 1'b0;
      vif.rx_sop   <= 1'b0;
      vif.rx_eop   <= 1'b0;
      rx_idle_due = 1'b0;
    end
  end

  task automatic send(int func, bit [127:0] hdr, bit has_data, bit [63:0] data);
    rx_idle_due = 1'b0;
    vif.rx_valid <= 1'b1;
    vif.rx_sop   <= 1'b1;
    vif.rx_eop   <= !has_data;
    vif.rx_data  <= hdr;
    vif.rx_func  <= 6'(func);
    do @(posedge clk); while (!vif.rx_ready);
    if (has_data) begin
      vif.rx_sop  <= 1'b0;
      vif.rx_eop  <= 1'b1;
      vif.rx_data <= {64'd0, data};
      do @(posedge clk); while (!vif.rx_ready);
    end
    rx_idle_due = 1'b1;
  endtask

  function automatic bit [127:0] mrd(int len, bit [7:0] tag, bit [15:0] addr);
    bit [31:0] dw0 = {3'b000, 5'b00000, 14'd0, 10'(len)};
    bit [31:0] dw1 = {PF_RID, tag, (len == 1) ? 4'h0 : 4'hF, 4'hF};
    return {32'd0, 16'd0, addr, dw1, dw0};
  endfunction

  function automatic bit [127:0] mwr(bit [15:0] addr);
    bit [31:0] dw0 = {3'b010, 5'b00000, 14'd0, 10'd1};
    bit [31:0] dw1 = {PF_RID, 8'd0, 4'h0, 4'hF};
    return {32'd0, 16'd0, addr, dw1, dw0};
  endfunction

  task automatic read_start(int func, int len, bit [15:0] addr, output bit [7:0] tag);
    tag = next_tag;
    next_tag++;
    cpls[tag].done = 0;
    send(func, mrd(len, tag, addr), 0, 32'd0);
  endtask

  task automatic wait_cpl(bit [7:0] tag, int timeout);
    longint start = vif.cycle;
    while (!cpls[tag].done && vif.cycle < start + timeout) @(posedge clk);
    check(cpls[tag].done, $sformatf("tag %0d got no completion in %0d cycles", tag, timeout));
  endtask

  task automatic read_reg(int func, bit [15:0] addr, output bit [31:0] value);
    bit [7:0] tag;
    read_start(func, 1, addr, tag);
    wait_cpl(tag, 4000);
    value = cpls[tag].dw[0];
  endtask

  task automatic write_reg(int func, bit [15:0] addr, bit [31:0] value);
    send(func, mwr(addr), 1, {32'd0, value});
  endtask

  task automatic write_two(int func, bit [15:0] addr, bit [63:0] value);
    bit [127:0] hdr = mwr(addr);
    hdr[9:0]   = 10'd2;
    hdr[39:36] = 4'hF;
    send(func, hdr, 1, value);
  endtask

  // Keeps the function active until its pool holds the words asked for.
  task automatic fill(int func, int words);
    bit [31:0] level = 0;
    bit [7:0] tag;
    longint start = vif.cycle;
    while (level < words && vif.cycle < start + 60000) begin
      read_start(func, 2, WINDOW, tag);
      wait_cpl(tag, 4000);
      repeat (200) @(posedge clk);
      read_reg(func, FN_LEVEL, level);
    end
    check(level >= words, $sformatf("function %0d pool reached only %0d words", func, level));
  endtask

  // Flags a completion of 2 DW or more that carries no word and no reason.
  function automatic void check_reason(bit [7:0] tag, string what);
    bit [31:0] h = cpls[tag].dw[0];
    bit reason = h[16] | h[17] | h[18];
    check(cpls[tag].status == 3'b000 && cpls[tag].len >= 2, $sformatf(
          "%s: status %0d length %0d", what, cpls[tag].status, cpls[tag].len));
    check(h[7:0] != 0 || reason, $sformatf(
          "%s: empty completion without busy, expired or reset flag (header %08h)", what, h));
  endfunction

  // SETUP
  `include "idle_inputs.svh"

  task automatic start(bit vfs);
    vif.rst_n = 1'b0;
    drive_idle_inputs(vfs, vfs ? 6'd4 : 6'd0, PF_RID);
    repeat (10) @(posedge clk);
    vif.rst_n <= 1'b1;
    wait (vif.rx_ready === 1'b1);
    @(posedge clk);
  endtask

  // POOL_ZERO AGAINST AN IMMEDIATE READ
  // The zeroize write and a 4-DW window read go out back to back, d idle
  // cycles apart (d < 0 puts the read first).
  task automatic run_zero_race();
    bit [7:0] tag;
    start(0);
    for (int d = -8; d <= 12; d++) begin
      fill(0, 8);
      if (d < 0) begin
        read_start(0, 4, WINDOW, tag);
        repeat (-d - 1) @(posedge clk);
        write_reg(0, POOL_ZERO, 32'h200);
      end else begin
        write_reg(0, POOL_ZERO, 32'h200);
        repeat (d) @(posedge clk);
        read_start(0, 4, WINDOW, tag);
      end
      wait_cpl(tag, 4000);
      $display("zero_race d=%0d header %08h", d, cpls[tag].dw[0]);
      check_reason(tag, $sformatf("zeroize race d=%0d", d));
      repeat (800) @(posedge clk);
    end
  endtask

  // FLR AGAINST AN IMMEDIATE READ
  // flr_req of VF 1 rises d cycles after the read header is sent (d < 0 raises it first).
  task automatic run_flr_race();
    bit [7:0] tag;
    int data_seen = 0;
    longint flr_cycle;
    start(1);
    for (int d = -4; d <= 16; d++) begin
      fill(1, 8);
      fork
        begin
          if (d < 0) repeat (-d) @(posedge clk);
          read_start(1, 4, WINDOW, tag);
        end
        begin
          if (d > 0) repeat (d) @(posedge clk);
          vif.flr_req[1] <= 1'b1;
          flr_cycle = vif.cycle;
        end
      join
      wait (vif.flr_done[1] === 1'b1);
      @(posedge clk);
      vif.flr_req[1] <= 1'b0;
      wait_cpl(tag, 4000);
      $display("flr_race d=%0d status %0d header %08h, completion %0d cycles after flr_req", d,
               cpls[tag].status, cpls[tag].dw[0], cpls[tag].cycle - flr_cycle);
      if (cpls[tag].status == 3'b000) begin
        bit [31:0] h = cpls[tag].dw[0];
        check_reason(tag, $sformatf("FLR race d=%0d", d));
        if (!h[18] && h[7:0] != 0 && cpls[tag].cycle > flr_cycle) data_seen++;
      end
      repeat (50) @(posedge clk);
    end
    $display("flr_race: %0d reads completed after flr_req with words and no reset flag", data_seen);
  endtask

  // EXPIRED READ BEHIND IMMEDIATE READS
  // A VF read is held on a pool that never refills, and TX is stopped just
  // before its deadline while PF reads are served from a full pool.
  task automatic run_expired_order();
    bit [7:0] held_tag;
    bit [7:0] pf_tags[4];
    int position = -1;
    start(1);
    fill(0, 64);
    noise_on = 1'b0;
    repeat (3000) @(posedge clk);

    read_start(1, 2, WINDOW, held_tag);
    repeat (1400) @(posedge clk);
    vif.tx_ready <= 1'b0;
    foreach (pf_tags[i]) read_start(0, 2, WINDOW, pf_tags[i]);
    repeat (300) @(posedge clk);
    check(!cpls[held_tag].done, "held read left while TX was stopped");
    tx_order.delete();
    vif.tx_ready <= 1'b1;

    wait_cpl(held_tag, 2000);
    foreach (pf_tags[i]) wait_cpl(pf_tags[i], 2000);
    foreach (tx_order[i]) if (tx_order[i] == held_tag) position = i;
    $display("expired_order: order after TX restart %p, held read %0d, header %08h", tx_order,
             held_tag, cpls[held_tag].dw[0]);
    check(cpls[held_tag].dw[0][17], "held read completed without the expired flag");
    check(position >= 0 && position <= 1, $sformatf(
          "expired completion left in position %0d, behind %0d completions not yet started",
          position,
          position - 1
          ));
  endtask

  // EVERY READ LENGTH
  // Reads of 1 to 16 DW at the top of the window, one at a time on a full pool.
  task automatic run_lengths();
    bit [7:0] tag;
    start(0);
    for (int len = 1; len <= 16; len++) begin
      fill(0, 32);
      read_start(0, len, WINDOW + 16'h1000 - 16'(4 * len), tag);
      wait_cpl(tag, 2000);
      check(cpls[tag].status == 3'b000 && cpls[tag].len == len, $sformatf(
            "L=%0d: status %0d length %0d", len, cpls[tag].status, cpls[tag].len));
      check(cpls[tag].dw[0][7:0] == 8'(4 * (len - 1)), $sformatf(
            "L=%0d: %0d valid bytes from a pool of 32 words or more", len, cpls[tag].dw[0][7:0]));
      check(cpls[tag].dw[0][18:16] == 3'b000, $sformatf(
            "L=%0d: flags %b", len, cpls[tag].dw[0][18:16]));
    end
  endtask

  // BACK-TO-BACK READS ON A FULL POOL
  // Four 2-DW reads of one function leave RX on consecutive cycles while its
  // pool holds far more than they ask for.
  task automatic run_burst();
    bit [ 7:0] tags  [4];
    bit [31:0] level;
    start(0);
    fill(0, 64);
    read_reg(0, FN_LEVEL, level);
    foreach (tags[i]) read_start(0, 2, WINDOW, tags[i]);
    foreach (tags[i]) wait_cpl(tags[i], 2000);
    foreach (tags[i]) begin
      $display("burst: read %0d header %08h, %0d cycles", i, cpls[tags[i]].dw[0],
               cpls[tags[i]].cycle);
      check(!cpls[tags[i]].dw[0][16], $sformatf(
            "read %0d of the burst completed busy with %0d words in the pool", i, level));
      check(cpls[tags[i]].dw[0][7:0] == 8'd4, $sformatf(
            "read %0d of the burst got %0d bytes", i, cpls[tags[i]].dw[0][7:0]));
    end
  endtask

  // HELD-READ LIMITS
  // 1-DW and 2-DW writes of HRT_CFG, out-of-range values and the limit seen
  // by reads on an empty pool.
  task automatic run_cfg();
    bit [31:0] value;
    bit [ 7:0] tags  [4];
    start(1);
    noise_on = 1'b0;
    write_two(0, HRT_CFG + 16'd4, {32'd9, 32'd0});
    read_reg(0, HRT_CFG + 16'd4, value);
    check(value == 32'd1, $sformatf("HRT_CFG[1] after writing 0 reads %0d", value));
    read_reg(0, HRT_CFG + 16'd8, value);
    check(value == 32'd8, $sformatf("HRT_CFG[2] after writing 9 reads %0d", value));
    read_reg(0, HRT_CFG, value);
    check(value == 32'd2, $sformatf("HRT_CFG[0] untouched reads %0d", value));

    // Limit 1 on VF 1: the second read on its empty pool is busy
    foreach (tags[i]) read_start(1, 2, WINDOW, tags[i]);
    repeat (100) @(posedge clk);
    read_reg(1, 16'h001C, value);
    check(value == 32'd1, $sformatf("FN_HELD of VF 1 reads %0d with limit 1", value));
    foreach (tags[i]) wait_cpl(tags[i], 2000);
    foreach (tags[i]) begin
      check(cpls[tags[i]].dw[0][16] == (i != 0), $sformatf(
            "VF 1 read %0d header %08h", i, cpls[tags[i]].dw[0]));
    end
    read_reg(1, 16'h0018, value);
    check(value == 32'd3, $sformatf("FN_BUSY of VF 1 reads %0d", value));
    read_reg(1, 16'h0014, value);
    check(value == 32'd4, $sformatf("FN_READS of VF 1 reads %0d", value));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "zero_race";
    case (test_name)
      "zero_race": run_zero_race();
      "flr_race": run_flr_race();
      "expired_order": run_expired_order();
      "lengths": run_lengths();
      "burst": run_burst();
      "cfg": run_cfg();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
