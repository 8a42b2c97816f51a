// AES pipeline testbench against FIPS 197 and Python's AES-256.
`timescale 1ns / 1ps

module tb_daes;

  `include "cm_drbg_defs.vh"

  localparam MAX_VECTORS = 8192;
  localparam LAT = CM_DRBG_AES_LAT;
  localparam META_W = CM_DRBG_META_W;
  localparam BLOCK_W = CM_DRBG_BLOCK_W;
  localparam KEY_W = CM_DRBG_KEY_W;

  // FIPS 197, appendix C.3
  localparam [KEY_W-1:0] FIPS_KEY =
      256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f;
  localparam [BLOCK_W-1:0] FIPS_PLAIN = 128'h00112233445566778899aabbccddeeff;
  localparam [BLOCK_W-1:0] FIPS_CIPHER = 128'h8ea2b7ca516745bfeafc49904b496089;

  // CLOCK AND DUT
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid = 1'b0;
  logic [  KEY_W-1:0] in_key = '0;
  logic [BLOCK_W-1:0] in_block = '0;
  logic [ META_W-1:0] in_meta = '0;
  logic               out_valid;
  logic [BLOCK_W-1:0] out_block;
  logic [ META_W-1:0] out_meta;

  always #1 clk = ~clk;

  cm_daes #(
      .META_W(META_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dseq_daes_valid(in_valid),
      .dseq_daes_key  (in_key),
      .dseq_daes_block(in_block),
      .dseq_daes_meta (in_meta),
      .daes_dseq_valid(out_valid),
      .daes_dseq_block(out_block),
      .daes_dseq_meta (out_meta)
  );

  // VECTORS
  logic [KEY_W-1:0] key_mem[MAX_VECTORS];
  logic [BLOCK_W-1:0] block_mem[MAX_VECTORS];
  logic [BLOCK_W-1:0] cipher_mem[MAX_VECTORS];
  int vector_count;

  // SCOREBOARD
  // Each block taken is expected back exactly LAT edges later.
  typedef struct {
    logic [BLOCK_W-1:0] cipher;
    logic [META_W-1:0]  meta;
    longint             due;
    int                 index;
  } expect_t;

  expect_t pending[$];
  longint cycle = 0;
  int errors = 0;
  int sent = 0;
  int checked = 0;
  logic [BLOCK_W-1:0] next_cipher;  // expected result of the block being driven
  int next_index;
  string test_name;

  function automatic logic [META_W-1:0] random_meta();
    logic [META_W-1:0] meta;
    for (int i = 0; i < META_W; i += 32) meta[i+:32] = $urandom;
    return meta;
  endfunction

  always @(posedge clk) begin
    expect_t item;
    cycle <= cycle + 1;
    if (rst_n && in_valid) begin
      item.cipher = next_cipher;
      item.meta   = in_meta;
      item.due    = cycle + LAT;
      item.index  = next_index;
      pending.push_back(item);
      sent++;
    end
    if (out_valid !== 1'b0 && rst_n) begin
      if (out_valid !== 1'b1) begin
        errors++;
        $error("[%0d] daes_dseq_valid is %b", cycle, out_valid);
      end else if (pending.size() == 0) begin
        errors++;
        $error("[%0d] output block %h with nothing sent", cycle, out_block);
      end else begin
        item = pending.pop_front();
        checked++;
        if (item.due != cycle) begin
          errors++;
          $error("[%0d] block %0d out after %0d cycles, expected %0d", cycle, item.index,
                 cycle - item.due + LAT, LAT);
        end
        if (out_block !== item.cipher) begin
          errors++;
          $error("[%0d] block %0d: %h, expected %h", cycle, item.index, out_block, item.cipher);
        end
        if (out_meta !== item.meta) begin
          errors++;
          $error("[%0d] block %0d: meta %h, expected %h", cycle, item.index, out_meta, item.meta);
        end
      end
    end
    if (pending.size() > 0 && pending[0].due < cycle) begin
      errors++;
      $error("[%0d] block %0d never came out (due at %0d)", cycle, pending[0].index,
             pending[0].due);
      void'(pending.pop_front());
    end
  end

  // STIMULUS
  // Inputs change after the edge, so the next edge samples them.
  task automatic drive(logic [KEY_W-1:0] key, logic [BLOCK_W-1:0] block, logic [BLOCK_W-1:0] cipher,
                       int index);
    in_valid    <= 1'b1;
    in_key      <= key;
    in_block    <= block;
    in_meta     <= random_meta();
    next_cipher <= cipher;
    next_index  <= index;
    @(posedge clk);
  endtask

  // Junk on the data inputs while valid is low
  task automatic idle(int cycles);
    repeat (cycles) begin
      in_valid <= 1'b0;
      in_key   <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      in_block <= {$urandom, $urandom, $urandom, $urandom};
      in_meta  <= random_meta();
      @(posedge clk);
    end
  endtask

  task automatic load_vectors();
    int fd;
    fd = $fopen("count.txt", "r");
    if (fd == 0) $fatal(1, "count.txt missing; run gen_vectors.py first");
    void'($fscanf(fd, "%d", vector_count));
    $fclose(fd);
    if (vector_count < 1 || vector_count > MAX_VECTORS)
      $fatal(1, "vector count %0d out of range", vector_count);
    $readmemh("keys.hex", key_mem);
    $readmemh("blocks.hex", block_mem);
    $readmemh("ciphers.hex", cipher_mem);
    if ($isunknown(cipher_mem[vector_count-1])) $fatal(1, "ciphers.hex is short");
  endtask

  // Segments of back-to-back blocks, sparse blocks and single gaps
  task automatic run_random();
    int index = 0;
    while (index < vector_count) begin
      int length = $urandom_range(300, 20);
      int percent;
      case ($urandom_range(
          3, 0
      ))
        0: percent = 100;
        1: percent = 90;
        2: percent = 50;
        default: percent = 10;
      endcase
      for (int i = 0; i < length && index < vector_count; i++) begin
        if ($urandom_range(99, 0) < percent) begin
          drive(key_mem[index], block_mem[index], cipher_mem[index], index);
          index++;
        end else begin
          idle(1);
        end
      end
    end
  endtask

  // WATCHDOG
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: %0d blocks sent, %0d checked", sent, checked);
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "fips";
    repeat (5) @(posedge clk);
    idle(3);
    rst_n <= 1'b1;
    idle(4);

    case (test_name)
      "fips": begin
        drive(FIPS_KEY, FIPS_PLAIN, FIPS_CIPHER, 0);
        idle(2 * LAT);
        for (int i = 1; i <= 3; i++) drive(FIPS_KEY, FIPS_PLAIN, FIPS_CIPHER, i);
      end
      "random": begin
        load_vectors();
        run_random();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    idle(LAT + 4);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d blocks still expected", pending.size());
    end
    if (checked != sent || sent == 0) begin
      errors++;
      $error("%0d blocks sent, %0d checked", sent, checked);
    end
    $display("summary: test %s, %0d blocks checked, %0d errors", test_name, checked, errors);
    if (errors > 0) $fatal(1, "test %s failed", test_name);
    $display("test %s passed", test_name);
    $finish;
  end

endmodule
