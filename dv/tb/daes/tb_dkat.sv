// Self-test testbench playing command intake, sequencer, seed fetch and response.
`timescale 1ns / 1ps

module tb_dkat;

  `include "cm_drbg_defs.vh"

  localparam BLOCK_W = CM_DRBG_BLOCK_W;
  localparam KEY_W = CM_DRBG_KEY_W;
  localparam MAX_BEATS = 32;
  localparam INIT_CYCLES = 70;  // state store zeroing
  localparam LIMIT = 1500;  // self-test time limit

  // CLOCK AND DUT
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               dstate_init_done = 1'b0;
  logic               dcmd_kat_run = 1'b0;
  logic               engine_idle = 1'b1;
  logic               dkat_dcmd_valid;
  logic               dcmd_dkat_ready = 1'b0;
  logic [BLOCK_W-1:0] dkat_dcmd_data;
  logic               dkat_dcmd_sop;
  logic               dkat_dcmd_eop;
  logic               dseed_dkat_req_valid = 1'b0;
  logic               dseed_dkat_req_gen = 1'b0;
  logic               dkat_dseed_valid;
  logic [BLOCK_W-1:0] dkat_dseed_data;
  logic               dkat_dseed_last;
  logic [        1:0] dkat_dseed_status;
  logic               dkat_dseed_gen;
  logic               drsp_dkat_valid = 1'b0;
  logic [BLOCK_W-1:0] drsp_dkat_data = '0;
  logic               drsp_dkat_last = 1'b0;
  logic [        2:0] drsp_dkat_status = '0;
  logic               dkat_dseq_valid;
  logic               dseq_dkat_ready = 1'b0;
  logic [  KEY_W-1:0] dkat_dseq_key;
  logic [BLOCK_W-1:0] dkat_dseq_block;
  logic               dseq_dkat_valid;
  logic [BLOCK_W-1:0] dseq_dkat_block;
  logic               dkat_busy;
  logic               dkat_fail;
  logic               dkat_err_valid;

  always #1 clk = ~clk;

  cm_dkat dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dstate_init_done    (dstate_init_done),
      .dcmd_kat_run        (dcmd_kat_run),
      .engine_idle         (engine_idle),
      .dkat_dcmd_valid     (dkat_dcmd_valid),
      .dcmd_dkat_ready     (dcmd_dkat_ready),
      .dkat_dcmd_data      (dkat_dcmd_data),
      .dkat_dcmd_sop       (dkat_dcmd_sop),
      .dkat_dcmd_eop       (dkat_dcmd_eop),
      .dseed_dkat_req_valid(dseed_dkat_req_valid),
      .dseed_dkat_req_gen  (dseed_dkat_req_gen),
      .dkat_dseed_valid    (dkat_dseed_valid),
      .dkat_dseed_data     (dkat_dseed_data),
      .dkat_dseed_last     (dkat_dseed_last),
      .dkat_dseed_status   (dkat_dseed_status),
      .dkat_dseed_gen      (dkat_dseed_gen),
      .drsp_dkat_valid     (drsp_dkat_valid),
      .drsp_dkat_data      (drsp_dkat_data),
      .drsp_dkat_last      (drsp_dkat_last),
      .drsp_dkat_status    (drsp_dkat_status),
      .dkat_dseq_valid     (dkat_dseq_valid),
      .dseq_dkat_ready     (dseq_dkat_ready),
      .dkat_dseq_key       (dkat_dseq_key),
      .dkat_dseq_block     (dkat_dseq_block),
      .dseq_dkat_valid     (dseq_dkat_valid),
      .dseq_dkat_block     (dseq_dkat_block),
      .dkat_busy           (dkat_busy),
      .dkat_fail           (dkat_fail),
      .dkat_err_valid      (dkat_err_valid)
  );

  // RAW BLOCKS THROUGH THE AES PIPELINE
  logic aes_valid = 1'b0;
  logic [KEY_W-1:0] aes_key = '0;
  logic [BLOCK_W-1:0] aes_block = '0;
  logic [BLOCK_W-1:0] aes_out;
  logic [CM_DRBG_META_W-1:0] aes_meta_out;
  bit flip_raw;

  cm_daes #(
      .META_W(CM_DRBG_META_W)
  ) u_aes (
      .clk            (clk),
      .rst_n          (rst_n),
      .dseq_daes_valid(aes_valid),
      .dseq_daes_key  (aes_key),
      .dseq_daes_block(aes_block),
      .dseq_daes_meta ({CM_DRBG_META_W{1'b0}}),
      .daes_dseq_valid(dseq_dkat_valid),
      .daes_dseq_block(aes_out),
      .daes_dseq_meta (aes_meta_out)
  );

  assign dseq_dkat_block = aes_out ^ {127'b0, flip_raw};

  always @(posedge clk) begin
    dseq_dkat_ready <= $urandom_range(1, 0);
    aes_valid       <= dkat_dseq_valid && dseq_dkat_ready;
    aes_key         <= dkat_dseq_key;
    aes_block       <= dkat_dseq_block;
  end

  // VECTORS
  logic [131:0] cmd_mem[MAX_BEATS];
  logic [131:0] rsp_mem[MAX_BEATS];
  logic [BLOCK_W-1:0] seed_mem[6];
  int cmd_count;
  int rsp_count;

  // RUN STATE
  string test_name;
  int errors = 0;
  int cmd_index;
  int err_pulses;
  int seed_answers;
  bit gen_bit;
  int started[$];  // steps whose last command beat was taken
  int open_tag;
  bit corrupt_block;  // second block of the second generate
  bit drop_response;  // of the first generate
  bit extra_seed;  // a request during the first generate

  function automatic void check(bit ok, string message);
    if (ok) return;
    errors++;
    $error("[%0t] %s", $time, message);
  endfunction

  // COMMAND INTAKE
  always @(posedge clk) begin
    dcmd_dkat_ready <= $urandom_range(9, 0) < 7;
    if (dkat_dcmd_valid && dcmd_dkat_ready) begin
      check(cmd_index < cmd_count, "command beat beyond the sequence");
      if (cmd_index < cmd_count) begin
        check({dkat_dcmd_sop, dkat_dcmd_eop, dkat_dcmd_data} == cmd_mem[cmd_index][129:0],
              $sformatf(
              "command beat %0d: sop %b eop %b %h, expected %h",
              cmd_index,
              dkat_dcmd_sop,
              dkat_dcmd_eop,
              dkat_dcmd_data,
              cmd_mem[cmd_index]
              ));
        if (dkat_dcmd_sop) open_tag = dkat_dcmd_data[CM_DRBG_F_TAG_LO+:2];
        if (dkat_dcmd_eop) started.push_back(open_tag);
      end
      cmd_index++;
    end
    if (dkat_err_valid) err_pulses++;
  end

  // SEED FETCH
  task automatic request_seed(bit expect_ok, int first);
    dseed_dkat_req_valid <= 1'b1;
    dseed_dkat_req_gen   <= gen_bit;
    @(posedge clk);
    dseed_dkat_req_valid <= 1'b0;
    while (!dkat_dseed_valid) @(posedge clk);
    for (int beat = 0; beat < (expect_ok ? 3 : 1); beat++) begin
      check(dkat_dseed_valid, $sformatf("gap in seed answer at beat %0d", beat));
      check(dkat_dseed_gen == gen_bit, "seed answer with the wrong generation bit");
      check(dkat_dseed_last == (beat == (expect_ok ? 2 : 0)), $sformatf(
            "seed beat %0d: last %b", beat, dkat_dseed_last));
      if (expect_ok) begin
        check(dkat_dseed_status == CM_DRBG_SEED_OK, "seed status not OK");
        check(dkat_dseed_data == seed_mem[first+beat], $sformatf(
              "seed beat %0d: %h, expected %h", beat, dkat_dseed_data, seed_mem[first+beat]));
      end else begin
        check(dkat_dseed_status == CM_DRBG_SEED_EMPTY, "unexpected request not answered EMPTY");
      end
      @(posedge clk);
    end
    check(!dkat_dseed_valid, "seed answer longer than expected");
    gen_bit = !gen_bit;
    seed_answers++;
  endtask

  // RESPONSES
  task automatic respond(int first);
    int beat = first;
    int gap;
    bit last;
    do begin
      last = rsp_mem[beat][131];
      drsp_dkat_valid  <= 1'b1;
      drsp_dkat_last   <= last;
      drsp_dkat_status <= rsp_mem[beat][130:128];
      drsp_dkat_data   <= rsp_mem[beat][127:0] ^ {127'b0, corrupt_block && beat == rsp_count - 1};
      @(posedge clk);

      // One write per cycle, because Verilator does not always keep the
      // later of two writes to one variable in a time step
      gap = $urandom_range(2, 0);
      if (gap > 0 || last) begin
        drsp_dkat_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      beat++;
    end while (!last);
  endtask

  // Steps 0 and 2 fetch a seed first, and steps 1 and 3 answer with two blocks.
  task automatic engine();
    int step;
    int first_beat[4] = '{0, 1, 3, 4};
    forever begin
      while (started.size() == 0) @(posedge clk);
      step = started.pop_front();
      repeat ($urandom_range(20, 4)) @(posedge clk);
      if (step % 2 == 0) request_seed(1, 3 * (step / 2));
      if (step == 1 && extra_seed) request_seed(0, 0);
      repeat ($urandom_range(30, 8)) @(posedge clk);
      if (!(step == 1 && drop_response)) respond(first_beat[step]);
    end
  endtask

  // RUNS
  task automatic wait_run_end(output int cycles);
    cycles = 0;
    while (dkat_busy && cycles < 2 * LIMIT) begin
      @(posedge clk);
      cycles++;
    end
    check(!dkat_busy, "self-test still busy");
  endtask

  task automatic new_run();
    cmd_index  = 0;
    err_pulses = 0;
    started.delete();
  endtask

  task automatic rerun(bit expect_fail, string what);
    int cycles;
    new_run();
    engine_idle  <= 1'b1;
    dcmd_kat_run <= 1'b1;
    @(posedge clk);
    dcmd_kat_run <= 1'b0;
    @(posedge clk);
    check(dkat_busy, $sformatf("%s: rerun did not start", what));
    wait_run_end(cycles);
    judge(expect_fail, what, cycles);
  endtask

  task automatic judge(bit expect_fail, string what, int cycles);
    repeat (2) @(posedge clk);
    check(dkat_fail == expect_fail, $sformatf("%s: kat_fail %b", what, dkat_fail));
    check(err_pulses == int'(expect_fail), $sformatf("%s: %0d error events", what, err_pulses));
    $display("%s: run of %0d cycles, %0d command beats, fail %b", what, cycles, cmd_index,
             dkat_fail);
  endtask

  task automatic load_vectors();
    int fd;
    fd = $fopen("counts.txt", "r");
    if (fd == 0) $fatal(1, "counts.txt missing; run gen_dkat.py first");
    void'($fscanf(fd, "%d %d", cmd_count, rsp_count));
    $fclose(fd);
    if (cmd_count != 13 || rsp_count != 6) $fatal(1, "vector counts %0d %0d", cmd_count, rsp_count);
    $readmemh("commands.hex", cmd_mem);
    $readmemh("responses.hex", rsp_mem);
    $readmemh("seeds.hex", seed_mem);
  endtask

  initial begin
    repeat (20 * LIMIT) @(posedge clk);
    $fatal(1, "watchdog: test %s still running", test_name);
  end

  initial begin
    int cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pass";
    load_vectors();
    case (test_name)
      "pass":  ;
      "raw":   flip_raw = 1;
      "block": corrupt_block = 1;
      "hang":  drop_response = 1;
      "seed":  extra_seed = 1;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    new_run();
    fork
      engine();
    join_none

    // Reset, state store zeroing and the first run
    repeat (3) @(posedge clk);
    check(dkat_busy, "not busy in reset");
    rst_n <= 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    check(dkat_busy && !dkat_dcmd_valid && !dkat_dseq_valid, "self-test began before zeroing");
    dstate_init_done <= 1'b1;
    wait_run_end(cycles);
    judge(test_name != "pass", "after reset", cycles + INIT_CYCLES);
    if (test_name == "hang") check(cycles + INIT_CYCLES >= LIMIT - 2, "hang ended early");
    check(seed_answers == (test_name == "hang" ? 1 : test_name == "seed" ? 3 : 2), $sformatf(
          "%0d seed answers", seed_answers));

    // A request while the engine is busy is ignored
    engine_idle  <= 1'b0;
    dcmd_kat_run <= 1'b1;
    @(posedge clk);
    dcmd_kat_run <= 1'b0;
    repeat (3) @(posedge clk);
    check(!dkat_busy, "rerun taken while the engine was busy");

    // Faults cleared, so the rerun passes and clears kat_fail
    flip_raw      = 0;
    corrupt_block = 0;
    drop_response = 0;
    extra_seed    = 0;
    repeat (50) @(posedge clk);
    rerun(0, "rerun");
    if (test_name == "pass") begin
      corrupt_block = 1;
      rerun(1, "rerun with a bad block");
    end

    $display("summary: test %s, %0d errors", test_name, errors);
    if (errors > 0) $fatal(1, "test %s failed", test_name);
    $display("test %s passed", test_name);
    $finish;
  end

endmodule
