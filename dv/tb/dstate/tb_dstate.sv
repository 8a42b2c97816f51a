module tb_dstate;

  localparam int NINST = 34;
  localparam int NWORDS = 6;
  localparam int WATCHDOG = 200_000;

  // DUT PORTS
  logic         clk = 0;
  logic         rst_n = 0;
  logic         dseq_dstate_rd_valid = 0;
  logic         dstate_dseq_rd_ready;
  logic [  5:0] dseq_dstate_rd_row = '0;
  logic         dstate_dseq_rd_valid;
  logic [255:0] dstate_dseq_rd_key;
  logic [127:0] dstate_dseq_rd_v;
  logic         dstate_dseq_rd_double;
  logic         dseq_dstate_wr_valid = 0;
  logic [  5:0] dseq_dstate_wr_row = '0;
  logic [255:0] dseq_dstate_wr_key = '0;
  logic [127:0] dseq_dstate_wr_v = '0;
  logic         dstate_init_done;
  logic         dstate_stat_single;
  logic         dstate_stat_double;

  always #1 clk = ~clk;

  cm_dstate dut (.*);

  // REFERENCE MODEL
  typedef struct {
    longint due;
    int row;
    logic [383:0] state;
    int err;  // 0 clean, 1 corrected, 2 double
  } read_t;

  logic [383:0] model_state[NINST];
  int model_err[NINST];
  read_t reads_q[$];
  string test_name;
  int checks;
  int errors;
  int reads_done;
  int reads_taken;
  int singles_seen;
  int doubles_seen;
  longint cycle;

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  function automatic logic [255:0] random_bits256();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  // Hamming code by positions: data at positions 3 to 71 that are not powers
  // of two, check bit i over the positions with bit i set, parity over all.
  function automatic logic [71:0] encode_word(logic [63:0] data);
    logic [71:0] by_position;
    logic [6:0] check;
    int n = 0;
    by_position = '0;
    for (int p = 3; p < 72; p++) begin
      if ((p & (p - 1)) != 0) begin
        by_position[p] = data[n];
        n++;
      end
    end
    for (int i = 0; i < 7; i++) begin
      check[i] = 0;
      for (int p = 1; p < 72; p++) if (((p >> i) & 1) != 0) check[i] ^= by_position[p];
    end
    return {^{data, check}, check, data};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // Reads see every write of earlier cycles
      if (dstate_dseq_rd_valid) begin
        if (reads_q.size() == 0) begin
          fail("read data with no read outstanding");
        end else begin
          automatic read_t r = reads_q.pop_front();
          automatic logic [383:0] expect_state = (r.err == 2) ? '0 : r.state;
          checks++;
          reads_done++;
          if (r.due != cycle)
            fail($sformatf("row %0d read data %0d cycles late", r.row, cycle - r.due));
          if ({dstate_dseq_rd_key, dstate_dseq_rd_v} !== expect_state)
            fail($sformatf(
                 "row %0d read %h, expected %h",
                 r.row,
                 {
                   dstate_dseq_rd_key, dstate_dseq_rd_v
                 },
                 expect_state
                 ));
          if (dstate_dseq_rd_double !== (r.err == 2))
            fail($sformatf("row %0d double flag %b", r.row, dstate_dseq_rd_double));
          if (dstate_stat_single !== (r.err == 1))
            fail($sformatf("row %0d single count pulse %b", r.row, dstate_stat_single));
          if (dstate_stat_double !== (r.err == 2))
            fail($sformatf("row %0d double count pulse %b", r.row, dstate_stat_double));
        end
      end else if (dstate_stat_single || dstate_stat_double) begin
        fail("error count pulse without read data");
      end
      if (reads_q.size() != 0 && reads_q[0].due < cycle) fail("read data missing");

      if (dseq_dstate_rd_valid && dstate_dseq_rd_ready) begin
        read_t r;
        if (dseq_dstate_wr_valid) fail("read taken in the cycle of a write");
        r.due   = cycle + 2;
        r.row   = dseq_dstate_rd_row;
        r.state = model_state[dseq_dstate_rd_row];
        r.err   = model_err[dseq_dstate_rd_row];
        reads_q.push_back(r);
        reads_taken++;
      end
      if (dseq_dstate_wr_valid) begin
        model_state[dseq_dstate_wr_row] = {dseq_dstate_wr_key, dseq_dstate_wr_v};
        model_err[dseq_dstate_wr_row]   = 0;
      end
      if (dstate_stat_single) singles_seen++;
      if (dstate_stat_double) doubles_seen++;
    end
  end

  // RAM ACCESS
  function automatic logic [71:0] peek_word(int row, int word);
    logic [255:0] line;
    if (word < 3) line = dut.g_ram[0].u_ram.g_macro_64x256.u_macro.mem[row];
    else line = dut.g_ram[1].u_ram.g_macro_64x256.u_macro.mem[row];
    return line[72*(word%3)+:72];
  endfunction

  function automatic void flip_bit(int row, int word, int position);
    if (word < 3) dut.g_ram[0].u_ram.g_macro_64x256.u_macro.mem[row][72*(word%3)+position] ^= 1'b1;
    else dut.g_ram[1].u_ram.g_macro_64x256.u_macro.mem[row][72*(word%3)+position] ^= 1'b1;
  endfunction

  // DRIVERS
  // Inputs change only on the falling edge, so no simulator can order them
  // against the monitor on the rising edge. Every task starts and ends there.
  task automatic read_row(int row);
    int taken = reads_taken;
    dseq_dstate_rd_valid = 1;
    dseq_dstate_rd_row   = row[5:0];
    do @(negedge clk); while (reads_taken == taken);
    dseq_dstate_rd_valid = 0;
  endtask

  task automatic write_row(int row, logic [255:0] key, logic [127:0] v);
    dseq_dstate_wr_valid = 1;
    dseq_dstate_wr_row   = row[5:0];
    dseq_dstate_wr_key   = key;
    dseq_dstate_wr_v     = v;
    @(negedge clk);
    dseq_dstate_wr_valid = 0;
  endtask

  task automatic drain();
    repeat (4) @(negedge clk);
    if (reads_q.size() != 0) fail("reads left without data");
  endtask

  task automatic reset_dut();
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int r = 0; r < NINST; r++) begin
      model_state[r] = '0;
      model_err[r]   = 0;
    end
  endtask

  // TESTS
  // Every row reads zero after reset, with check bits that a separate encoder
  // agrees with, and no read is taken before the zeroing ends.
  task automatic test_init();
    int waited = 0;
    dseq_dstate_rd_valid = 1;
    dseq_dstate_rd_row   = 6'd5;
    while (reads_taken == 0) begin
      if (dstate_dseq_rd_ready && !dstate_init_done) fail("read ready before dstate_init_done");
      waited++;
      @(negedge clk);
    end
    checks++;
    if (waited < 64 || waited > 70) fail($sformatf("first read taken after %0d cycles", waited));
    dseq_dstate_rd_valid = 0;
    for (int r = 0; r < NINST; r++) read_row(r);
    drain();
    for (int r = 0; r < 64; r++) begin
      for (int w = 0; w < NWORDS; w++) begin
        checks++;
        if (peek_word(r, w) !== encode_word(64'd0))
          fail($sformatf("row %0d word %0d not zero", r, w));
      end
    end
  endtask

  // Random reads and writes, back to back, against the model
  task automatic test_random();
    wait (dstate_init_done);
    @(negedge clk);
    fork
      begin
        repeat (3000) begin
          if ($urandom_range(99, 0) < 35) begin
            write_row($urandom_range(NINST - 1, 0), random_bits256(), random_bits256());
          end else begin
            @(negedge clk);
          end
        end
      end
      begin
        repeat (2500) begin
          if ($urandom_range(99, 0) < 70) read_row($urandom_range(NINST - 1, 0));
          else @(negedge clk);
        end
      end
    join
    drain();
    for (int r = 0; r < NINST; r++) begin
      logic [383:0] state = model_state[r];
      for (int w = 0; w < NWORDS; w++) begin
        checks++;
        if (peek_word(r, w) !== encode_word(state[64*w+:64]))
          fail($sformatf("row %0d word %0d stored with wrong check bits", r, w));
      end
    end
    if (reads_done < 1000) fail($sformatf("only %0d reads done", reads_done));
  endtask

  // Flipped bits in the macro model: one per word is corrected, two in one
  // word give a double error and a zero state, and both kinds count as double.
  task automatic test_ecc();
    int row;
    wait (dstate_init_done);
    @(negedge clk);
    for (int r = 0; r < NINST; r++) write_row(r, random_bits256(), random_bits256());
    for (int trial = 0; trial < 400; trial++) begin
      int kind = trial % 4;
      int word = $urandom_range(NWORDS - 1, 0);
      int first = $urandom_range(71, 0);
      int second;
      do second = $urandom_range(71, 0); while (second == first);
      row = $urandom_range(NINST - 1, 0);
      case (kind)
        0: begin
          flip_bit(row, word, first);
          model_err[row] = 1;
        end
        1: begin
          for (int w = 0; w < NWORDS; w++) flip_bit(row, w, $urandom_range(71, 0));
          model_err[row] = 1;
        end
        2: begin
          flip_bit(row, word, first);
          flip_bit(row, word, second);
          model_err[row] = 2;
        end
        default: begin
          flip_bit(row, word, first);
          flip_bit(row, word, second);
          flip_bit(row, (word + 1) % NWORDS, first);
          model_err[row] = 2;
        end
      endcase
      read_row(row);
      drain();
      // A fresh write repairs the row for the next trial
      write_row(row, random_bits256(), random_bits256());
    end
    drain();
    checks++;
    if (singles_seen != 200 || doubles_seen != 200)
      fail($sformatf(
           "%0d single and %0d double pulses, expected 200 each", singles_seen, doubles_seen));
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    reset_dut();
    case (test_name)
      "init": test_init();
      "random": test_random();
      "ecc": test_ecc();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (10) @(negedge clk);
    if (checks == 0) fail("no checks made");
    $display("tb_dstate %s: %0d checks, %0d reads, %0d errors", test_name, checks, reads_done,
             errors);
    if (errors != 0) $fatal(1, "tb_dstate %s failed", test_name);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, WATCHDOG);
  end

endmodule
