// Seed fetch: per-instance requests, four seed buffers, answer checks and timeouts.
`include "cm_drbg_widths.vh"

module cm_dseed (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // SEED PORT
    output wire                          seed_req_valid,
    input  wire                          seed_req_ready,
    output wire [   `CM_DRBG_INST_W-1:0] seed_req_instance,
    output wire                          seed_req_gen,
    input  wire                          seed_rsp_valid,
    output wire                          seed_rsp_ready,
    input  wire [   `CM_DRBG_INST_W-1:0] seed_rsp_instance,
    input  wire                          seed_rsp_gen,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] seed_rsp_data,
    input  wire                          seed_rsp_last,
    input  wire [`CM_DRBG_SEED_ST_W-1:0] seed_rsp_status,
    input  wire [`CM_DRBG_TIMEOUT_W-1:0] dcmd_seed_timeout,

    // SEQUENCER
    input  wire                       dseq_dseed_req_valid,
    input  wire [`CM_DRBG_INST_W-1:0] dseq_dseed_req_instance,
    output reg                        dseed_dseq_done_valid,
    output reg  [`CM_DRBG_INST_W-1:0] dseed_dseq_done_instance,
    output reg                        dseed_dseq_done_ok,
    output reg  [ `CM_DRBG_BUF_W-1:0] dseed_dseq_done_buf,
    input  wire [ `CM_DRBG_BUF_W-1:0] dseq_dseed_sel,
    output wire [`CM_DRBG_SEED_W-1:0] dseed_dseq_seed,
    input  wire                       dseq_dseed_rel_valid,
    input  wire [ `CM_DRBG_BUF_W-1:0] dseq_dseed_rel_buf,

    // SELF-TEST
    output wire                          dseed_dkat_req_valid,
    output wire                          dseed_dkat_req_gen,
    input  wire                          dkat_dseed_valid,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] dkat_dseed_data,
    input  wire                          dkat_dseed_last,
    input  wire [`CM_DRBG_SEED_ST_W-1:0] dkat_dseed_status,
    input  wire                          dkat_dseed_gen,
    input  wire                          dkat_busy,

    // STATUS
    output wire [`CM_DRBG_NFUNC-1:0] dseed_flr_done,
    output wire                      dseed_idle,
    output reg                       dseed_stat_used,
    output reg                       dseed_stat_fail,
    output reg                       dseed_stat_late
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [CM_DRBG_INST_W-1:0] KAT_INST = CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];

  // Buffer states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_WAIT = 3'd1;  // request reserved, not yet sent
  localparam [ST_W-1:0] ST_OPEN = 3'd2;  // request sent, beats arriving
  localparam [ST_W-1:0] ST_DONE_OK = 3'd3;  // seed complete, end not yet reported
  localparam [ST_W-1:0] ST_DONE_FAIL = 3'd4;  // request failed, end not yet reported
  localparam [ST_W-1:0] ST_FULL = 3'd5;  // seed reported, held for the sequencer
  localparam [ST_W-1:0] ST_CANCELLED = 3'd6;  // cancelled by an FLR before it was sent
  localparam [ST_W-1:0] ST_DRAINING = 3'd7;  // cancelled request sent, answer dropped

  localparam [1:0] LAST_BEAT = CM_DRBG_STR_BEATS - 1;

  // REQUESTS IN FLIGHT
  reg  [                      ST_W-1:0] buf_state_q                [0:CM_DRBG_NBUF-1];
  reg  [            CM_DRBG_INST_W-1:0] buf_inst_q                 [0:CM_DRBG_NBUF-1];
  reg                                   buf_gen_q                  [0:CM_DRBG_NBUF-1];
  reg  [                           1:0] buf_beat_q                 [0:CM_DRBG_NBUF-1];
  reg  [         CM_DRBG_TIMEOUT_W-1:0] buf_timer_q                [0:CM_DRBG_NBUF-1];
  reg  [            CM_DRBG_SEED_W-1:0] buf_data_q                 [0:CM_DRBG_NBUF-1];

  wire [             CM_DRBG_NINST-1:0] flr_inst = {1'b0, flr_req};
  wire [              CM_DRBG_NBUF-1:0] buf_free;
  wire [              CM_DRBG_NBUF-1:0] buf_ended;
  wire [              CM_DRBG_NBUF-1:0] buf_flr;
  wire [CM_DRBG_NBUF*CM_DRBG_NINST-1:0] buf_out_each;
  wire [CM_DRBG_NBUF*CM_DRBG_NINST-1:0] buf_own_each;

  genvar b;
  generate
    for (b = 0; b < CM_DRBG_NBUF; b = b + 1) begin : g_view
      wire [CM_DRBG_NINST-1:0] inst_bit = {{(CM_DRBG_NINST - 1) {1'b0}}, 1'b1} << buf_inst_q[b];
      wire live = (buf_state_q[b] == ST_WAIT) || (buf_state_q[b] == ST_OPEN) || buf_ended[b];
      wire cancelled = (buf_state_q[b] == ST_CANCELLED) || (buf_state_q[b] == ST_DRAINING);
      wire outstanding = live || cancelled;
      wire owned = live || (buf_state_q[b] == ST_FULL);

      assign buf_free[b] = (buf_state_q[b] == ST_FREE);
      assign buf_ended[b] = (buf_state_q[b] == ST_DONE_OK) || (buf_state_q[b] == ST_DONE_FAIL);
      assign buf_flr[b] = flr_inst[buf_inst_q[b]];
      assign buf_out_each[b*CM_DRBG_NINST+:CM_DRBG_NINST] = outstanding ? inst_bit :
          {CM_DRBG_NINST{1'b0}};
      assign buf_own_each[b*CM_DRBG_NINST+:CM_DRBG_NINST] = owned ? inst_bit :
          {CM_DRBG_NINST{1'b0}};
    end
  endgenerate

  reg [CM_DRBG_NINST-1:0] inst_out;
  reg [CM_DRBG_NINST-1:0] inst_own;
  integer k;

  always @(*) begin
    inst_out = {CM_DRBG_NINST{1'b0}};
    inst_own = {CM_DRBG_NINST{1'b0}};
    for (k = 0; k < CM_DRBG_NBUF; k = k + 1) begin
      inst_out = inst_out | buf_out_each[k*CM_DRBG_NINST+:CM_DRBG_NINST];
      inst_own = inst_own | buf_own_each[k*CM_DRBG_NINST+:CM_DRBG_NINST];
    end
  end

  // WANT BITS AND ROUND ROBIN
  reg [CM_DRBG_NINST-1:0] want_q;
  reg [CM_DRBG_NINST-1:0] gen_q;
  reg [CM_DRBG_INST_W-1:0] last_inst_q;
  reg req_valid_q;
  reg req_kat_q;
  reg [CM_DRBG_INST_W-1:0] req_inst_q;
  reg req_gen_q;
  reg [CM_DRBG_BUF_W-1:0] req_buf_q;

  wire [CM_DRBG_NINST-1:0] candidates = want_q & ~inst_out & ~flr_inst;
  wire [CM_DRBG_NINST-1:0] last_bit = {{(CM_DRBG_NINST - 1) {1'b0}}, 1'b1} << last_inst_q;
  wire [CM_DRBG_NINST-1:0] after_last = ~((last_bit << 1) - 1'b1);
  wire [CM_DRBG_NINST-1:0] candidates_after = candidates & after_last;
  reg [CM_DRBG_INST_W-1:0] pick_inst;
  reg [CM_DRBG_BUF_W-1:0] pick_buf;

  always @(*) begin
    pick_inst = {CM_DRBG_INST_W{1'b0}};
    for (k = CM_DRBG_NINST - 1; k >= 0; k = k - 1) begin
      if (candidates_after != {CM_DRBG_NINST{1'b0}} ? candidates_after[k] : candidates[k]) begin
        pick_inst = k[CM_DRBG_INST_W-1:0];
      end
    end
    pick_buf = {CM_DRBG_BUF_W{1'b0}};
    for (k = CM_DRBG_NBUF - 1; k >= 0; k = k - 1) begin
      if (buf_free[k]) begin
        pick_buf = k[CM_DRBG_BUF_W-1:0];
      end
    end
  end

  // The self-test takes its requests at once
  wire req_take = req_valid_q && (req_kat_q || seed_req_ready);
  wire load = (!req_valid_q || req_take) && (candidates != {CM_DRBG_NINST{1'b0}}) &&
      (buf_free != {CM_DRBG_NBUF{1'b0}});

  assign seed_req_valid = req_valid_q && !req_kat_q;
  assign seed_req_instance = req_inst_q;
  assign seed_req_gen = req_gen_q;
  assign dseed_dkat_req_valid = req_valid_q && req_kat_q;
  assign dseed_dkat_req_gen = req_gen_q;

  // An FLR clears the want bit but keeps the generation bit, so a late
  // answer to the cancelled request cannot match the next one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q      <= {CM_DRBG_NINST{1'b0}};
      gen_q       <= {CM_DRBG_NINST{1'b0}};
      last_inst_q <= {CM_DRBG_INST_W{1'b0}};
      req_valid_q <= 1'b0;
      req_kat_q   <= 1'b0;
      req_inst_q  <= {CM_DRBG_INST_W{1'b0}};
      req_gen_q   <= 1'b0;
      req_buf_q   <= {CM_DRBG_BUF_W{1'b0}};
    end else begin
      for (k = 0; k < CM_DRBG_NINST; k = k + 1) begin
        if (flr_inst[k] || (load && pick_inst == k[CM_DRBG_INST_W-1:0])) begin
          want_q[k] <= 1'b0;
        end else if (dseq_dseed_req_valid && dseq_dseed_req_instance == k[CM_DRBG_INST_W-1:0]) begin
          want_q[k] <= 1'b1;
        end
      end

      if (load) begin
        gen_q[pick_inst] <= !gen_q[pick_inst];
        last_inst_q      <= pick_inst;
        req_valid_q      <= 1'b1;
        req_kat_q        <= (pick_inst == KAT_INST);
        req_inst_q       <= pick_inst;
        req_gen_q        <= gen_q[pick_inst];
        req_buf_q        <= pick_buf;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // ANSWER BEATS
  // Beats are registered before they are judged. The self-test's beats are
  // taken only while it runs, and a port beat never answers instance 33.
  reg                         run_q;
  reg                         beat_valid_s1;
  reg                         beat_kat_s1;
  reg                         beat_foreign_s1;
  reg [   CM_DRBG_INST_W-1:0] beat_inst_s1;
  reg                         beat_gen_s1;
  reg [  CM_DRBG_BLOCK_W-1:0] beat_data_s1;
  reg                         beat_last_s1;
  reg [CM_DRBG_SEED_ST_W-1:0] beat_status_s1;

  assign seed_rsp_ready = run_q && !dkat_busy;

  wire port_beat = seed_rsp_valid && seed_rsp_ready;
  wire kat_beat = dkat_dseed_valid && dkat_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      beat_valid_s1   <= 1'b0;
      beat_kat_s1     <= 1'b0;
      beat_foreign_s1 <= 1'b0;
      beat_inst_s1    <= {CM_DRBG_INST_W{1'b0}};
      beat_gen_s1     <= 1'b0;
      beat_data_s1    <= {CM_DRBG_BLOCK_W{1'b0}};
      beat_last_s1    <= 1'b0;
      beat_status_s1  <= {CM_DRBG_SEED_ST_W{1'b0}};
    end else begin
      run_q         <= 1'b1;
      beat_valid_s1 <= port_beat || kat_beat;
      if (port_beat || kat_beat) begin
        beat_kat_s1     <= kat_beat;
        beat_foreign_s1 <= port_beat && (seed_rsp_instance >= KAT_INST);
        beat_inst_s1    <= kat_beat ? KAT_INST : seed_rsp_instance;
        beat_gen_s1     <= kat_beat ? dkat_dseed_gen : seed_rsp_gen;
        beat_data_s1    <= kat_beat ? dkat_dseed_data : seed_rsp_data;
        beat_last_s1    <= kat_beat ? dkat_dseed_last : seed_rsp_last;
        beat_status_s1  <= kat_beat ? dkat_dseed_status : seed_rsp_status;
      end
    end
  end

  // END REPORTS
  // One end is reported per cycle, lowest buffer first. An end whose
  // instance is in FLR is never reported.
  wire [ CM_DRBG_NBUF-1:0] reportable = buf_ended & ~buf_flr;
  reg  [CM_DRBG_BUF_W-1:0] report_buf;

  always @(*) begin
    report_buf = {CM_DRBG_BUF_W{1'b0}};
    for (k = CM_DRBG_NBUF - 1; k >= 0; k = k - 1) begin
      if (reportable[k]) begin
        report_buf = k[CM_DRBG_BUF_W-1:0];
      end
    end
  end

  wire report = (reportable != {CM_DRBG_NBUF{1'b0}});
  wire report_ok = (buf_state_q[report_buf] == ST_DONE_OK);
  wire [CM_DRBG_INST_W-1:0] report_inst = buf_inst_q[report_buf];

  // BUFFERS
  wire [CM_DRBG_NBUF-1:0] beat_match;

  generate
    for (b = 0; b < CM_DRBG_NBUF; b = b + 1) begin : g_buf
      wire alloc = load && (pick_buf == b);
      wire sent = req_take && (req_buf_q == b);
      wire released = dseq_dseed_rel_valid && (dseq_dseed_rel_buf == b);
      wire reported = report && (report_buf == b);
      // Self-test requests have no timeout, because SEED_TIMEOUT may be
      // shorter than the self-test's answer. One still open when the run
      // ends fails instead, or it would hold its buffer for good.
      wire kat_request = (buf_inst_q[b] == KAT_INST);
      wire timer_zero = (buf_timer_q[b] == {CM_DRBG_TIMEOUT_W{1'b0}});
      wire expired = kat_request ? !dkat_busy : timer_zero;
      wire beat_ok = (beat_status_s1 == CM_DRBG_SEED_OK);
      wire beat_third = (buf_beat_q[b] == LAST_BEAT);
      wire complete = beat_ok && beat_last_s1 && beat_third;
      wire malformed = !beat_ok || (beat_last_s1 != beat_third);

      wire beat_hit = beat_valid_s1 && !beat_foreign_s1 && (buf_inst_q[b] == beat_inst_s1) &&
          (buf_gen_q[b] == beat_gen_s1);
      wire answered = beat_hit && beat_last_s1;

      assign beat_match[b] = beat_hit && (buf_state_q[b] == ST_OPEN) && !buf_flr[b];

      // A cancelled request keeps its buffer until the source has finished
      // with it, so the port never sees more requests than there are buffers.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_state_q[b] <= ST_FREE;
          buf_inst_q[b]  <= {CM_DRBG_INST_W{1'b0}};
          buf_gen_q[b]   <= 1'b0;
          buf_beat_q[b]  <= 2'd0;
          buf_timer_q[b] <= {CM_DRBG_TIMEOUT_W{1'b0}};
          buf_data_q[b]  <= {CM_DRBG_SEED_W{1'b0}};
        end else begin
          case (buf_state_q[b])
            ST_FREE: begin
              if (alloc) begin
                buf_state_q[b] <= ST_WAIT;
                buf_inst_q[b]  <= pick_inst;
                buf_gen_q[b]   <= gen_q[pick_inst];
              end
            end

            ST_WAIT: begin
              if (sent) begin
                buf_state_q[b] <= buf_flr[b] ? ST_DRAINING : ST_OPEN;
                buf_beat_q[b]  <= 2'd0;
                buf_timer_q[b] <= dcmd_seed_timeout;
              end else if (buf_flr[b]) begin
                buf_state_q[b] <= ST_CANCELLED;
              end
            end

            // Valid must stay up, so the cancelled request still goes out
            ST_CANCELLED: begin
              if (sent) begin
                buf_state_q[b] <= ST_DRAINING;
                buf_timer_q[b] <= dcmd_seed_timeout;
              end
            end

            // The timer reaches zero in the last cycle a beat can be judged
            // in time, so a last beat in that cycle still completes the seed.
            ST_OPEN: begin
              buf_timer_q[b] <= buf_timer_q[b] - 1'b1;
              if (buf_flr[b]) begin
                buf_state_q[b] <= (answered || expired) ? ST_FREE : ST_DRAINING;
                buf_data_q[b]  <= {CM_DRBG_SEED_W{1'b0}};
              end else if (beat_match[b] && complete) begin
                buf_state_q[b]                     <= ST_DONE_OK;
                buf_data_q[b][CM_DRBG_BLOCK_W-1:0] <= beat_data_s1;
              end else if ((beat_match[b] && malformed) || expired) begin
                buf_state_q[b] <= ST_DONE_FAIL;
                buf_data_q[b]  <= {CM_DRBG_SEED_W{1'b0}};
              end else if (beat_match[b]) begin
                buf_beat_q[b] <= buf_beat_q[b] + 1'b1;
                if (buf_beat_q[b] == 2'd0) begin
                  buf_data_q[b][CM_DRBG_SEED_W-1-:CM_DRBG_BLOCK_W] <= beat_data_s1;
                end else begin
                  buf_data_q[b][CM_DRBG_BLOCK_W+:CM_DRBG_BLOCK_W] <= beat_data_s1;
                end
              end
            end

            ST_DONE_OK: begin
              if (buf_flr[b]) begin
                buf_state_q[b] <= ST_FREE;
                buf_data_q[b]  <= {CM_DRBG_SEED_W{1'b0}};
              end else if (reported) begin
                buf_state_q[b] <= ST_FULL;
              end
            end

            ST_DONE_FAIL: begin
              if (buf_flr[b] || reported) begin
                buf_state_q[b] <= ST_FREE;
              end
            end

            // The sequencer's last release of f comes no later than the
            // first FLR cycle, so the buffer can go at once without a late
            // release finding it with another owner.
            ST_FULL: begin
              if (released || buf_flr[b]) begin
                buf_state_q[b] <= ST_FREE;
                buf_data_q[b]  <= {CM_DRBG_SEED_W{1'b0}};
              end
            end

            ST_DRAINING: begin
              buf_timer_q[b] <= buf_timer_q[b] - 1'b1;
              if (answered || expired) begin
                buf_state_q[b] <= ST_FREE;
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dseed_dseq_done_valid    <= 1'b0;
      dseed_dseq_done_instance <= {CM_DRBG_INST_W{1'b0}};
      dseed_dseq_done_ok       <= 1'b0;
      dseed_dseq_done_buf      <= {CM_DRBG_BUF_W{1'b0}};
      dseed_stat_used          <= 1'b0;
      dseed_stat_fail          <= 1'b0;
      dseed_stat_late          <= 1'b0;
    end else begin
      dseed_dseq_done_valid <= report;
      dseed_dseq_done_instance <= report_inst;
      dseed_dseq_done_ok <= report_ok;
      dseed_dseq_done_buf <= report_buf;
      dseed_stat_used <= dseq_dseed_rel_valid && (buf_state_q[dseq_dseed_rel_buf] == ST_FULL);
      dseed_stat_fail <= report && !report_ok && (report_inst != KAT_INST);
      dseed_stat_late <= beat_valid_s1 && !beat_kat_s1 && (beat_match == {CM_DRBG_NBUF{1'b0}});
    end
  end

  assign dseed_dseq_seed = buf_data_q[dseq_dseed_sel];
  assign dseed_flr_done = flr_req & ~want_q[CM_DRBG_NFUNC-1:0] & ~inst_own[CM_DRBG_NFUNC-1:0];
  assign dseed_idle = (want_q == {CM_DRBG_NINST{1'b0}}) && !req_valid_q && (&buf_free);

endmodule
