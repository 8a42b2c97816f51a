// Posted merge testbench: three random producers and a stalling posted port.
`timescale 1ns / 1ps

module tb_txa_pmux;

  localparam PRODUCERS = 3;

  // CLOCK, RESET AND DUT
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic [  2:0] in_valid = '0;
  logic [  2:0] in_ready;
  logic [  2:0] in_sop = '0;
  logic [  2:0] in_eop = '0;
  logic [383:0] in_data = '0;
  logic         out_valid;
  logic         out_ready = 1'b0;
  logic         out_sop;
  logic         out_eop;
  logic [127:0] out_data;

  cm_txa_pmux dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_sop(in_sop),
      .in_eop(in_eop),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_sop(out_sop),
      .out_eop(out_eop),
      .out_data(out_data),
      .out_src()
  );

  // SETTINGS
  int tlps_each = 300;
  int ready_pct = 70;
  int gap_pct = 30;  // a producer pauses inside a TLP
  int start_pct = 15;  // an idle producer starts its next TLP
  int withdraw_pct = 0;  // a first beat not yet taken is withdrawn
  int errors = 0;
  int checks = 0;

  function automatic void fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endfunction

  // Every beat carries its producer, TLP number and beat number, so the
  // output identifies itself.
  function automatic logic [127:0] beat_of(int producer, int tlp, int beat);
    return {32'(producer), 32'(tlp), 32'(beat), 32'hC0DE_0000 | 32'(beat)};
  endfunction

  // PRODUCERS
  // A withdrawn TLP is dropped, so TLP numbers count sent and dropped ones
  // and the output must skip exactly the dropped numbers.
  int length[PRODUCERS][$];  // beats of each TLP still to send
  int sent[PRODUCERS];  // TLPs fully sent
  int dropped[PRODUCERS];
  int beat_at[PRODUCERS];
  int waiting_since[PRODUCERS];  // cycle the current TLP's first beat was offered
  int started[PRODUCERS][$];  // numbers of TLPs whose first beat was taken
  logic [PRODUCERS-1:0] withdrew_q = '0;  // lowered an offered first beat last cycle
  int received[PRODUCERS];
  int served_since[PRODUCERS][PRODUCERS];  // TLPs of q sent while p waited

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid   <= '0;
      withdrew_q <= '0;
      for (int p = 0; p < PRODUCERS; p++) begin
        beat_at[p] = 0;
        waiting_since[p] = -1;
      end
    end else begin
      automatic logic [PRODUCERS-1:0] withdrew = '0;
      for (int p = 0; p < PRODUCERS; p++) begin
        automatic bit taken = in_valid[p] && in_ready[p];
        if (taken) begin
          if (in_eop[p]) begin
            sent[p]++;
            void'(length[p].pop_front());
            beat_at[p] = 0;
          end else begin
            beat_at[p]++;
          end
        end
        if (in_valid[p] && !taken && beat_at[p] == 0 && $urandom_range(99) < withdraw_pct) begin
          dropped[p]++;
          void'(length[p].pop_front());
          in_valid[p] <= 1'b0;
          withdrew[p] = 1'b1;
          continue;
        end
        if (in_valid[p] && !taken) continue;
        if (length[p].size() == 0 || $urandom_range(
                99
            ) < gap_pct || (beat_at[p] == 0 && $urandom_range(
                99
            ) >= start_pct)) begin
          in_valid[p] <= 1'b0;
        end else begin
          in_valid[p] <= 1'b1;
          in_sop[p] <= (beat_at[p] == 0);
          in_eop[p] <= (beat_at[p] == length[p][0] - 1);
          in_data[128*p+:128] <= beat_of(p, sent[p] + dropped[p], beat_at[p]);
        end
      end
      withdrew_q <= withdrew;
      out_ready  <= ($urandom_range(99) < ready_pct);
    end
  end

  // OUTPUT CHECKS
  int cur_producer = -1;
  int cur_beat;

  always @(posedge clk) begin
    if (rst_n) begin
      // Beats pass straight through: the selected producer sees the port's
      // ready in the same cycle, and nobody else does.
      checks++;
      for (int p = 0; p < PRODUCERS; p++) begin
        if (withdrew_q[p]) for (int q = 0; q < PRODUCERS; q++) served_since[p][q] = 0;
        if (in_valid[p] && in_ready[p] && in_sop[p])
          started[p].push_back(int'(in_data[128*p+64+:32]));
      end
      if ($countones(in_ready) > 1) fail("two producers ready at once");
      for (int p = 0; p < PRODUCERS; p++) begin
        if (in_ready[p] && !(out_ready && in_valid[p]))
          fail($sformatf("producer %0d ready wrongly", p));
        if (in_ready[p] && (out_data !== in_data[128*p+:128] || out_sop !== in_sop[p] ||
                            out_eop !== in_eop[p]))
          fail($sformatf("output beat differs from producer %0d", p));
      end
      // The merge picks again one cycle after a withdrawal.
      if (out_ready && !out_valid && in_valid != 0 && cur_producer < 0 && withdrew_q == '0)
        fail("a producer waits while the port is free");

      if (out_valid && out_ready) begin
        automatic int producer = int'(out_data[127:96]);
        automatic int tlp = int'(out_data[95:64]);
        automatic int beat = int'(out_data[63:32]);
        if (out_sop) begin
          if (cur_producer >= 0) fail("TLP starts inside another");
          cur_producer = producer;
          cur_beat = 0;
          // Fairness: a producer waiting for the port lets each other
          // producer send at most one TLP ahead of it.
          for (int p = 0; p < PRODUCERS; p++) begin
            if (p == producer) continue;
            if (in_valid[p] && in_sop[p]) begin
              served_since[p][producer]++;
              checks++;
              if (served_since[p][producer] > 1)
                fail($sformatf("producer %0d passed twice by producer %0d", p, producer));
            end
          end
          for (int q = 0; q < PRODUCERS; q++) served_since[producer][q] = 0;
        end
        if (producer != cur_producer)
          fail($sformatf("beat of producer %0d inside a TLP of %0d", producer, cur_producer));
        if (started[producer].size() == 0)
          fail($sformatf("producer %0d TLP %0d sent but never started", producer, tlp));
        else if (tlp != started[producer][0])
          fail($sformatf(
               "producer %0d TLP %0d out of order, want %0d", producer, tlp, started[producer][0]));
        if (beat != cur_beat)
          fail($sformatf("producer %0d beat %0d out of order, want %0d", producer, beat, cur_beat));
        cur_beat++;
        if (out_eop) begin
          received[producer]++;
          if (started[producer].size() > 0) void'(started[producer].pop_front());
          cur_producer = -1;
        end
      end
    end
  end

  // MAIN
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    case (test_name)
      "random": begin
        ready_pct = 70;
        gap_pct   = 30;
        start_pct = 15;
      end
      "busy": begin
        ready_pct = 100;
        gap_pct   = 0;
        start_pct = 100;
      end
      "withdraw": begin
        ready_pct    = 40;
        gap_pct      = 20;
        start_pct    = 50;
        withdraw_pct = 3;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int p = 0; p < PRODUCERS; p++) begin
      sent[p] = 0;
      received[p] = 0;
      for (int i = 0; i < tlps_each; i++) length[p].push_back($urandom_range(8, 1));
    end
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    while ((sent[0] + sent[1] + sent[2] + dropped[0] + dropped[1] + dropped[2] < 3 * tlps_each) &&
           cycle < 100000)
    @(posedge clk);
    repeat (4) @(posedge clk);
    for (int p = 0; p < PRODUCERS; p++) begin
      checks++;
      if (received[p] != tlps_each - dropped[p])
        fail($sformatf(
             "producer %0d: %0d of %0d TLPs arrived", p, received[p], tlps_each - dropped[p]));
    end
    if (withdraw_pct > 0) begin
      checks++;
      if (dropped[0] + dropped[1] + dropped[2] == 0) fail("no first beat was withdrawn");
    end
    $display("tb_txa_pmux %s: %0d TLPs per producer, %0d withdrawn, %0d checks, %0d errors",
             test_name, tlps_each, dropped[0] + dropped[1] + dropped[2], checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "tb_txa_pmux %s failed", test_name);
    $finish;
  end

endmodule
