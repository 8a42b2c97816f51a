// Assertions on command intake: held commands, starts, string reads and refusals.
module cm_dcmd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 32:0] flr_req,
    input logic         cmd_ready,
    input logic         dkat_busy,
    input logic [ 33:0] dcmd_dseq_pend,
    input logic         dseq_dcmd_start_valid,
    input logic [  5:0] dseq_dcmd_start_instance,
    input logic         dcmd_dseq_desc_valid,
    input logic         dseq_dcmd_done_valid,
    input logic [  5:0] dseq_dcmd_done_instance,
    input logic         dseq_dcmd_str_valid,
    input logic [  6:0] dseq_dcmd_str_slot,
    input logic [  1:0] dseq_dcmd_str_beat,
    input logic [127:0] dcmd_dseq_str_data,
    input logic [ 32:0] dcmd_flr_done,
    input logic         port_close_valid,
    input logic [  5:0] port_close_inst,
    input logic         kat_close_valid,
    input logic         kat_close_bad,
    input logic         refuse_valid,
    input logic         ref_full,
    input logic [ 67:0] held,
    input logic         wr_valid,
    input logic [  7:0] wr_row,
    input logic [127:0] wr_data
);

  localparam int NINST = 34;
  localparam int KAT_INST = 33;
  localparam int ROWS = 256;

  // INDEPENDENT COUNT OF HELD COMMANDS
  // A closed command that is neither refused nor a malformed test command is
  // taken, and it is counted here whatever the unit decided about room.
  wire closed = port_close_valid || kat_close_valid;
  wire [5:0] closed_inst = kat_close_valid ? 6'(KAT_INST) : port_close_inst;
  wire taken = closed && !refuse_valid && !(kat_close_valid && kat_close_bad);
  wire [63:0] flr_ext = {31'd0, flr_req};

  int model_held[NINST];
  logic [NINST-1:0] running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NINST; i++) begin
        model_held[i] <= 0;
      end
      running <= '0;
    end else begin
      for (int i = 0; i < NINST; i++) begin
        if (i < 33 && flr_req[i]) begin
          model_held[i] <= 0;
          running[i] <= 1'b0;
        end else begin
          model_held[i] <= model_held[i] + int'(taken && closed_inst == 6'(i)) -
              int'(dseq_dcmd_done_valid && dseq_dcmd_done_instance == 6'(i) && model_held[i] > 0);
          if (dseq_dcmd_done_valid && dseq_dcmd_done_instance == 6'(i)) begin
            running[i] <= 1'b0;
          end else if (dseq_dcmd_start_valid && dseq_dcmd_start_instance == 6'(i)) begin
            running[i] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar i = 0; i < NINST; i++) begin : g_inst
    a_two_held :
    assert property (@(posedge clk) disable iff (!rst_n) model_held[i] <= 2)
    else $error("cm_dcmd: instance %0d holds %0d commands", i, model_held[i]);

    a_held_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(held[2*i+:2]) == model_held[i])
    else
      $error(
          "cm_dcmd: instance %0d shows %0d held commands, %0d expected",
          i,
          held[2*i+:2],
          model_held[i]
      );
  end

  // STARTS AND DESCRIPTORS
  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dcmd_start_valid |-> dseq_dcmd_start_instance < 6'(NINST) &&
      dcmd_dseq_pend[dseq_dcmd_start_instance] && !running[dseq_dcmd_start_instance])
  else
    $error(
        "cm_dcmd: start of instance %0d with no waiting command or one running",
        dseq_dcmd_start_instance
    );

  a_desc_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) dcmd_dseq_desc_valid == $past(
      dseq_dcmd_start_valid
  ))
  else $error("cm_dcmd: descriptor not exactly one cycle after its start");

  a_done_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dcmd_done_valid && !flr_ext[dseq_dcmd_done_instance] |->
      running[dseq_dcmd_done_instance])
  else $error("cm_dcmd: done of instance %0d with no command running", dseq_dcmd_done_instance);

  // STRING STORE
  // The store is mirrored from its write port. A row is compared only once
  // written, because the store itself has no reset.
  logic [127:0] mirror[ROWS];
  logic [ROWS-1:0] written;
  logic [127:0] expect_data;
  logic expect_valid;

  wire [7:0] rd_row = 8'({dseq_dcmd_str_slot, 1'b0} + {1'b0, dseq_dcmd_str_slot}) +
      8'(dseq_dcmd_str_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      expect_valid <= 1'b0;
    end else begin
      if (wr_valid) begin
        mirror[wr_row]  <= wr_data;
        written[wr_row] <= 1'b1;
      end
      expect_valid <= dseq_dcmd_str_valid && written[rd_row];
      expect_data  <= mirror[rd_row];
    end
  end

  a_no_write_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && dseq_dcmd_str_valid))
  else $error("cm_dcmd: string beat written in a sequencer read cycle");

  a_str_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid |-> dcmd_dseq_str_data == expect_data)
  else $error("cm_dcmd: string read answered with the wrong beat");

  // REFUSALS AND INTAKE
  a_refusal_room :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_valid |-> !ref_full)
  else $error("cm_dcmd: refusal pushed into a full queue");

  a_ready_selftest :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_busy |-> !cmd_ready)
  else $error("cm_dcmd: command port ready during the self-test");

  // A rerun starts only with the intake idle, so no port command can reach
  // its check while the self-test runs.
  a_no_check_in_selftest :
  assert property (@(posedge clk) disable iff (!rst_n) port_close_valid |-> !dkat_busy)
  else $error("cm_dcmd: port command checked during the self-test");

  a_flr_done_in_flr :
  assert property (@(posedge clk) disable iff (!rst_n) (dcmd_flr_done & ~flr_req) == '0)
  else $error("cm_dcmd: FLR done without its request");

endmodule

bind cm_dcmd cm_dcmd_chk u_cm_dcmd_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flr_req                 (flr_req),
    .cmd_ready               (cmd_ready),
    .dkat_busy               (dkat_busy),
    .dcmd_dseq_pend          (dcmd_dseq_pend),
    .dseq_dcmd_start_valid   (dseq_dcmd_start_valid),
    .dseq_dcmd_start_instance(dseq_dcmd_start_instance),
    .dcmd_dseq_desc_valid    (dcmd_dseq_desc_valid),
    .dseq_dcmd_done_valid    (dseq_dcmd_done_valid),
    .dseq_dcmd_done_instance (dseq_dcmd_done_instance),
    .dseq_dcmd_str_valid     (dseq_dcmd_str_valid),
    .dseq_dcmd_str_slot      (dseq_dcmd_str_slot),
    .dseq_dcmd_str_beat      (dseq_dcmd_str_beat),
    .dcmd_dseq_str_data      (dcmd_dseq_str_data),
    .dcmd_flr_done           (dcmd_flr_done),
    .port_close_valid        (port_close_valid),
    .port_close_inst         (port_close_inst),
    .kat_close_valid         (kat_close_valid),
    .kat_close_bad           (kat_close_bad),
    .refuse_valid            (refuse_valid),
    .ref_full                (ref_full),
    .held                    (held),
    .wr_valid                (wr_valid),
    .wr_row                  (wr_row),
    .wr_data                 (wr_data)
);
