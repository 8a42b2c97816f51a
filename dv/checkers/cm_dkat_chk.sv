// Assertions for the self-test's run, verdict and handshakes.
module cm_dkat_chk #(
    parameter LIMIT = 1500
) (
    input logic         clk,
    input logic         rst_n,
    input logic         dkat_busy,
    input logic         dkat_fail,
    input logic         dkat_err_valid,
    input logic         dkat_dcmd_valid,
    input logic         dcmd_dkat_ready,
    input logic [127:0] dkat_dcmd_data,
    input logic         dkat_dcmd_sop,
    input logic         dkat_dcmd_eop,
    input logic         dkat_dseq_valid,
    input logic         dseq_dkat_ready,
    input logic         dseq_dkat_valid,
    input logic [127:0] dseq_dkat_block,
    input logic         drsp_dkat_valid,
    input logic [127:0] drsp_dkat_data,
    input logic         drsp_dkat_last,
    input logic [  2:0] drsp_dkat_status,
    input logic         dseed_dkat_req_valid,
    input logic         dkat_dseed_valid,
    input logic         dkat_dseed_last,
    input logic [  1:0] dkat_dseed_status
);

  `include "cm_drbg_defs.vh"
  `include "cm_drbg_kat.vh"

  // RUN RECORD
  // Responses 1 and 3 are the generates, whose two beats carry the blocks.
  int run_cycles;
  int responses;
  int data_beats;
  int seed_requests;
  int seed_beats;
  bit raw_seen;
  bit mismatch;
  logic [255:0] gen_blocks;
  wire complete = raw_seen && responses == 4;
  wire expect_fail = mismatch || !complete;

  assign gen_blocks = (responses == 1) ? CM_DRBG_KAT_GEN1 : CM_DRBG_KAT_GEN2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !dkat_busy) begin
      run_cycles    <= 0;
      responses     <= 0;
      data_beats    <= 0;
      seed_requests <= 0;
      raw_seen      <= 1'b0;
      mismatch      <= 1'b0;
    end else begin
      run_cycles <= run_cycles + 1;
      if (dseq_dkat_valid) begin
        raw_seen <= 1'b1;
        if (raw_seen || dseq_dkat_block != CM_DRBG_KAT_AES_CIPHER) mismatch <= 1'b1;
      end
      if (drsp_dkat_valid) begin
        if (drsp_dkat_status != CM_DRBG_ST_OK || responses > 3) mismatch <= 1'b1;
        if (responses % 2 == 1) begin
          if (data_beats > 1 || drsp_dkat_data != gen_blocks[255-128*data_beats-:128])
            mismatch <= 1'b1;
          if (drsp_dkat_last != (data_beats == 1)) mismatch <= 1'b1;
          data_beats <= drsp_dkat_last ? 0 : data_beats + 1;
        end else if (!drsp_dkat_last) begin
          mismatch <= 1'b1;
        end
        if (drsp_dkat_last) responses <= responses + 1;
      end
      if (dseed_dkat_req_valid) begin
        seed_requests <= seed_requests + 1;
        if (seed_requests >= 2) mismatch <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_beats <= 0;
    else if (dkat_dseed_valid) seed_beats <= dkat_dseed_last ? 0 : seed_beats + 1;
  end

  // RUN AND VERDICT
  a_busy_in_reset :
  assert property (@(posedge clk) !rst_n |=> dkat_busy)
  else $error("cm_dkat not busy after reset");

  a_busy_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      dkat_busy
  ) |-> complete || run_cycles == LIMIT)
  else $error("cm_dkat ended a run before its last compare and before its time limit");

  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_busy |-> run_cycles < LIMIT)
  else $error("cm_dkat still busy after %0d cycles", LIMIT);

  a_fail_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      dkat_busy
  ) |-> dkat_fail == expect_fail)
  else $error("cm_dkat verdict %b, the run's compares give %b", dkat_fail, expect_fail);

  a_fail_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) !$fell(dkat_busy) |-> $stable(dkat_fail))
  else $error("cm_dkat changed its verdict during a run");

  a_err_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      dkat_busy
  ) |-> dkat_err_valid == expect_fail)
  else $error("cm_dkat error event does not match the run's verdict");

  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_err_valid |-> $fell(dkat_busy))
  else $error("cm_dkat error event outside the end of a run");

  // HANDSHAKES
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_dcmd_valid || dkat_dseq_valid |-> dkat_busy)
  else $error("cm_dkat issued a command or a raw block while idle");

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dkat_dcmd_valid && !dcmd_dkat_ready && dkat_busy |=> !dkat_busy ||
      (dkat_dcmd_valid && $stable(
      dkat_dcmd_data
  ) && $stable(
      dkat_dcmd_sop
  ) && $stable(
      dkat_dcmd_eop
  )))
  else $error("cm_dkat changed a command beat before it was taken");

  a_raw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dkat_dseq_valid && !dseq_dkat_ready && dkat_busy |=> !dkat_busy || dkat_dseq_valid)
  else $error("cm_dkat withdrew its raw block");

  a_seed_ok_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      dkat_dseed_valid && dkat_dseed_status == CM_DRBG_SEED_OK |-> dkat_dseed_last == (seed_beats == 2))
  else $error("cm_dkat seed answer is not three beats");

  a_seed_error_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      dkat_dseed_valid && dkat_dseed_status != CM_DRBG_SEED_OK |-> dkat_dseed_last && seed_beats == 0)
  else $error("cm_dkat seed refusal is not a single beat");

  a_seed_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_dseed_valid && !dkat_dseed_last |=> dkat_dseed_valid)
  else $error("cm_dkat left a gap inside a seed answer");

endmodule

bind cm_dkat cm_dkat_chk #(
    .LIMIT(LIMIT)
) u_cm_dkat_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dkat_busy           (dkat_busy),
    .dkat_fail           (dkat_fail),
    .dkat_err_valid      (dkat_err_valid),
    .dkat_dcmd_valid     (dkat_dcmd_valid),
    .dcmd_dkat_ready     (dcmd_dkat_ready),
    .dkat_dcmd_data      (dkat_dcmd_data),
    .dkat_dcmd_sop       (dkat_dcmd_sop),
    .dkat_dcmd_eop       (dkat_dcmd_eop),
    .dkat_dseq_valid     (dkat_dseq_valid),
    .dseq_dkat_ready     (dseq_dkat_ready),
    .dseq_dkat_valid     (dseq_dkat_valid),
    .dseq_dkat_block     (dseq_dkat_block),
    .drsp_dkat_valid     (drsp_dkat_valid),
    .drsp_dkat_data      (drsp_dkat_data),
    .drsp_dkat_last      (drsp_dkat_last),
    .drsp_dkat_status    (drsp_dkat_status),
    .dseed_dkat_req_valid(dseed_dkat_req_valid),
    .dkat_dseed_valid    (dkat_dseed_valid),
    .dkat_dseed_last     (dkat_dseed_last),
    .dkat_dseed_status   (dkat_dseed_status)
);
