// Assertions for the seed fetch of the CTR_DRBG engine.
module cm_dseed_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [32:0] flr_req,
    input logic        seed_req_valid,
    input logic        seed_req_ready,
    input logic [ 5:0] seed_req_instance,
    input logic        seed_req_gen,
    input logic        seed_rsp_valid,
    input logic        seed_rsp_ready,
    input logic [ 5:0] seed_rsp_instance,
    input logic        seed_rsp_gen,
    input logic        seed_rsp_last,
    input logic [15:0] dcmd_seed_timeout,
    input logic        dseed_dseq_done_valid,
    input logic [ 5:0] dseed_dseq_done_instance,
    input logic        dseed_dseq_done_ok,
    input logic [ 1:0] dseed_dseq_done_buf,
    input logic        dseq_dseed_rel_valid,
    input logic [ 1:0] dseq_dseed_rel_buf,
    input logic        dseed_dkat_req_valid,
    input logic        dseed_dkat_req_gen,
    input logic        dkat_busy,
    input logic [32:0] dseed_flr_done
);

  localparam int NINST = 34;
  localparam int NBUF = 4;
  localparam int KAT_INST = 33;
  // Cycles from a timeout to its end report: the timer, the judging stage,
  // the report register and up to three other ends reported first.
  localparam int END_SLACK = 8;

  wire [NINST-1:0] flr_inst = {1'b0, flr_req};
  wire port_take = seed_req_valid && seed_req_ready;
  wire take = port_take || dseed_dkat_req_valid;
  wire [5:0] take_inst = dseed_dkat_req_valid ? 6'(KAT_INST) : seed_req_instance;
  wire take_gen = dseed_dkat_req_valid ? dseed_dkat_req_gen : seed_req_gen;

  // REFERENCE STATE
  // A request that meets an FLR of its instance before or in the cycle it is
  // taken is cancelled and is never reported. Cancelled or not, it stays
  // unanswered at the port until its last beat is taken, its end is
  // reported or its timeout has passed.
  logic [NINST-1:0] outstanding;
  logic [NINST-1:0] unanswered;
  logic [NINST-1:0] asked_gen;
  int age[NINST];
  int limit[NINST];
  int kat_idle;
  logic [NINST-1:0] gen_known;
  logic [NINST-1:0] gen_next;
  logic shown_cancelled;
  logic [NBUF-1:0] held;
  logic [5:0] owner[NBUF];

  wire take_cancelled = shown_cancelled || flr_inst[take_inst];
  wire port_last = seed_rsp_valid && seed_rsp_ready && seed_rsp_last &&
      (seed_rsp_instance < KAT_INST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      unanswered <= '0;
      asked_gen <= '0;
      gen_known <= '0;
      gen_next <= '0;
      shown_cancelled <= 0;
      held <= '0;
      kat_idle <= 0;
      for (int i = 0; i < NINST; i++) begin
        age[i]   <= 0;
        limit[i] <= 0;
      end
      for (int b = 0; b < NBUF; b++) owner[b] <= '0;
    end else begin
      for (int i = 0; i < NINST; i++) age[i] <= (unanswered[i] || outstanding[i]) ? age[i] + 1 : 0;
      kat_idle <= (outstanding[KAT_INST] && !dkat_busy) ? kat_idle + 1 : 0;
      for (int i = 0; i < KAT_INST; i++) if (age[i] > limit[i]) unanswered[i] <= 0;
      if (port_last && asked_gen[seed_rsp_instance] == seed_rsp_gen) begin
        unanswered[seed_rsp_instance] <= 0;
      end

      if (seed_req_valid && !seed_req_ready) begin
        shown_cancelled <= shown_cancelled || flr_inst[seed_req_instance];
      end else begin
        shown_cancelled <= 0;
      end
      if (take) begin
        gen_known[take_inst] <= 1;
        gen_next[take_inst] <= !take_gen;
        unanswered[take_inst] <= 1;
        asked_gen[take_inst] <= take_gen;
        age[take_inst] <= 0;
        limit[take_inst] <= dcmd_seed_timeout;
        if (!take_cancelled) outstanding[take_inst] <= 1;
      end
      if (dseed_dseq_done_valid) begin
        outstanding[dseed_dseq_done_instance] <= 0;
        unanswered[dseed_dseq_done_instance]  <= 0;
      end
      for (int i = 0; i < NINST; i++) if (flr_inst[i]) outstanding[i] <= 0;

      // A release is still allowed in the first cycle of the owner's FLR
      for (int b = 0; b < NBUF; b++) if (flr_inst[owner[b]]) held[b] <= 0;
      if (dseq_dseed_rel_valid) held[dseq_dseed_rel_buf] <= 0;
      if (dseed_dseq_done_valid && dseed_dseq_done_ok) begin
        held[dseed_dseq_done_buf]  <= 1;
        owner[dseed_dseq_done_buf] <= dseed_dseq_done_instance;
      end
    end
  end

  // REQUESTS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_req_valid && !seed_req_ready |=> seed_req_valid && $stable(
      {seed_req_instance, seed_req_gen}
  ))
  else $error("seed request dropped or changed before it was taken");

  a_req_port_instance :
  assert property (@(posedge clk) disable iff (!rst_n) seed_req_valid |-> seed_req_instance < KAT_INST)
  else $error("seed request for instance %0d on the port", seed_req_instance);

  a_one_per_instance :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !outstanding[take_inst] && !unanswered[take_inst])
  else $error("second seed request of instance %0d outstanding", take_inst);

  a_gen_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && gen_known[take_inst] |-> take_gen == gen_next[take_inst])
  else $error("generation bit of instance %0d did not flip", take_inst);

  a_four_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      outstanding | unanswered
  ) + $countones(
      held
  ) <= NBUF)
  else $error("more seed requests and held seeds than buffers");

  for (genvar i = 0; i < KAT_INST; i++) begin : g_inst
    a_request_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[i] |-> age[i] <= limit[i] + END_SLACK)
    else $error("seed request of instance %0d neither ended nor timed out", i);
  end

  a_kat_request_ends :
  assert property (@(posedge clk) disable iff (!rst_n) kat_idle <= END_SLACK)
  else $error("self-test seed request still open after the self-test ended");

  // ENDS AND BUFFERS
  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseed_dseq_done_valid |-> outstanding[dseed_dseq_done_instance])
  else $error("seed end reported for instance %0d with no request", dseed_dseq_done_instance);

  a_buffer_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseed_dseq_done_valid && dseed_dseq_done_ok |-> !held[dseed_dseq_done_buf])
  else $error("seed buffer %0d given out again before its release", dseed_dseq_done_buf);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) dseq_dseed_rel_valid |-> held[dseq_dseed_rel_buf])
  else $error("seed buffer %0d released without a seed in it", dseq_dseed_rel_buf);

  // PORT READY AND FLR
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_busy |-> !seed_rsp_ready)
  else $error("seed answers taken during the self-test");

  a_flr_done :
  assert property (@(posedge clk) disable iff (!rst_n) (dseed_flr_done & ~flr_req) == '0)
  else $error("dseed_flr_done without FLR");

endmodule

bind cm_dseed cm_dseed_chk u_cm_dseed_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .flr_req                 (flr_req),
    .seed_req_valid          (seed_req_valid),
    .seed_req_ready          (seed_req_ready),
    .seed_req_instance       (seed_req_instance),
    .seed_req_gen            (seed_req_gen),
    .seed_rsp_valid          (seed_rsp_valid),
    .seed_rsp_ready          (seed_rsp_ready),
    .seed_rsp_instance       (seed_rsp_instance),
    .seed_rsp_gen            (seed_rsp_gen),
    .seed_rsp_last           (seed_rsp_last),
    .dcmd_seed_timeout       (dcmd_seed_timeout),
    .dseed_dseq_done_valid   (dseed_dseq_done_valid),
    .dseed_dseq_done_instance(dseed_dseq_done_instance),
    .dseed_dseq_done_ok      (dseed_dseq_done_ok),
    .dseed_dseq_done_buf     (dseed_dseq_done_buf),
    .dseq_dseed_rel_valid    (dseq_dseed_rel_valid),
    .dseq_dseed_rel_buf      (dseq_dseed_rel_buf),
    .dseed_dkat_req_valid    (dseed_dkat_req_valid),
    .dseed_dkat_req_gen      (dseed_dkat_req_gen),
    .dkat_busy               (dkat_busy),
    .dseed_flr_done          (dseed_flr_done)
);
