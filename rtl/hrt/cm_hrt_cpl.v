// Held-read completions: pool requests, word collection and the TX packet stream.
`include "cm_widths.vh"

module cm_hrt_cpl (
    input wire clk,
    input wire rst_n,

    // completion jobs
    input  wire                    job_valid,
    output wire                    job_ready,
    input  wire [  `CM_FUNC_W-1:0] job_func,
    input  wire [   `CM_RID_W-1:0] job_rid,
    input  wire [   `CM_TAG_W-1:0] job_tag,
    input  wire [    `CM_TC_W-1:0] job_tc,
    input  wire [  `CM_ATTR_W-1:0] job_attr,
    input  wire [    `CM_LA_W-1:0] job_la,
    input  wire [    `CM_BC_W-1:0] job_bc,
    input  wire [`CM_RD_LEN_W-1:0] job_len,
    input  wire [             3:0] job_words,    // words a pool request asks for
    input  wire                    job_want,     // take words from the pool
    input  wire                    job_busy,
    input  wire                    job_expired,
    input  wire                    job_reset,

    // pool manager
    output wire                  hrt_pool_req_valid,
    input  wire                  pool_hrt_req_ready,
    output wire [`CM_FUNC_W-1:0] hrt_pool_req_func,
    output wire [           3:0] hrt_pool_req_words,
    input  wire                  pool_hrt_gnt_valid,
    input  wire [           3:0] pool_hrt_gnt_words,
    input  wire                  pool_hrt_gnt_blocked,
    input  wire                  pool_hrt_word_valid,
    input  wire [          31:0] pool_hrt_word_data,
    input  wire                  pool_hrt_word_bad,

    // health
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,
    input wire                             cnd_kat_ok,

    // grant taken and completion sent
    output wire                  grant_pop_valid,
    output wire [`CM_FUNC_W-1:0] grant_pop_func,
    output wire [           3:0] grant_pop_words,  // words the request asked for
    output wire                  done_valid,
    output wire [`CM_FUNC_W-1:0] done_func,
    output wire                  done_busy,
    output wire                  done_expired,

    // TX arbiter
    output wire                  hrt_txa_valid,
    input  wire                  txa_hrt_ready,
    output wire                  hrt_txa_sop,
    output wire                  hrt_txa_eop,
    output wire [`CM_BEAT_W-1:0] hrt_txa_data
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cm_cpl.vh"

  // FIFO fill counts and flags that cannot fire are left open on purpose.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam WORDS = CM_RD_MAX_DW - 1;  // data words after the payload header
  localparam CNT_W = 4;
  localparam INFL_DEPTH = 4;
  localparam INFL_AW = 2;
  localparam WFIFO_DEPTH = 32;
  localparam WFIFO_AW = 5;
  localparam CREDIT_W = WFIFO_AW + 1;

  // Job and record layouts
  localparam JOB_FLAGS_W = 4;  // want, busy, expired, reset
  localparam JOB_W = CM_FUNC_W + CM_RR_W + JOB_FLAGS_W;
  localparam DATA_W = CM_DW_W + WORDS * CM_WORD_W;
  localparam REC_W = CM_FUNC_W + CM_RR_W + DATA_W;

  // IN-FLIGHT JOBS
  wire [JOB_W-1:0] job_data = {
    job_func,
    job_rid,
    job_tag,
    job_tc,
    job_attr,
    job_la,
    job_bc,
    job_len,
    job_want,
    job_busy,
    job_expired,
    job_reset
  };

  wire infl_full;
  wire infl_empty;
  wire [JOB_W-1:0] head;
  wire infl_pop;

  reg [CREDIT_W-1:0] credit_q;  // word FIFO slots not yet promised to a request
  wire credit_ok = (credit_q >= {2'b00, job_words});

  assign hrt_pool_req_valid = job_valid & job_want & ~infl_full & credit_ok;
  assign hrt_pool_req_func  = job_func;
  assign hrt_pool_req_words = job_words;

  wire req_fire = hrt_pool_req_valid & pool_hrt_req_ready;
  wire job_fire = req_fire | (job_valid & ~job_want & ~infl_full);

  assign job_ready = job_fire;

  cm_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(INFL_DEPTH),
      .AW   (INFL_AW)
  ) u_infl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_fire),
      .push_data(job_data),
      .pop      (infl_pop),
      .pop_data (head),
      .full     (infl_full),
      .empty    (infl_empty),
      .count    ()
  );

  wire [  CM_FUNC_W-1:0] head_func = head[JOB_W-1-:CM_FUNC_W];
  wire [   CM_RID_W-1:0] head_rid = head[JOB_FLAGS_W+CM_RR_RID_LO+:CM_RID_W];
  wire [   CM_TAG_W-1:0] head_tag = head[JOB_FLAGS_W+CM_RR_TAG_LO+:CM_TAG_W];
  wire [    CM_TC_W-1:0] head_tc = head[JOB_FLAGS_W+CM_RR_TC_LO+:CM_TC_W];
  wire [  CM_ATTR_W-1:0] head_attr = head[JOB_FLAGS_W+CM_RR_ATTR_LO+:CM_ATTR_W];
  wire [    CM_LA_W-1:0] head_la = head[JOB_FLAGS_W+CM_RR_LA_LO+:CM_LA_W];
  wire [    CM_BC_W-1:0] head_bc = head[JOB_FLAGS_W+CM_RR_BC_LO+:CM_BC_W];
  wire [CM_RD_LEN_W-1:0] head_len = head[JOB_FLAGS_W+CM_RR_LEN_LO+:CM_RD_LEN_W];
  wire                   head_want = head[3];
  wire                   head_busy = head[2];
  wire                   head_expired = head[1];
  wire                   head_reset = head[0];
  wire [      CNT_W-1:0] head_words = head_len[CNT_W-1:0] - 1'b1;

  // GRANTS AND WORDS
  // The pool has no backpressure. Grants never outnumber the in-flight jobs,
  // and word slots are promised at the request, so neither FIFO can overflow.
  wire                   gnt_empty;
  wire [      CNT_W-1:0] gnt_words;
  wire                   gnt_blocked;
  wire                   gnt_pop;

  cm_fifo #(
      .WIDTH(CNT_W + 1),
      .DEPTH(INFL_DEPTH),
      .AW   (INFL_AW)
  ) u_gnt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pool_hrt_gnt_valid),
      .push_data({pool_hrt_gnt_blocked, pool_hrt_gnt_words}),
      .pop      (gnt_pop),
      .pop_data ({gnt_blocked, gnt_words}),
      .full     (),
      .empty    (gnt_empty),
      .count    ()
  );

  wire               word_empty;
  wire [CM_WORD_W:0] word_head;
  wire               word_pop;

  cm_fifo #(
      .WIDTH(CM_WORD_W + 1),
      .DEPTH(WFIFO_DEPTH),
      .AW   (WFIFO_AW)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pool_hrt_word_valid),
      .push_data({pool_hrt_word_bad, pool_hrt_word_data}),
      .pop      (word_pop),
      .pop_data (word_head),
      .full     (),
      .empty    (word_empty),
      .count    ()
  );

  // COLLECTOR
  reg                  have_grant_q;
  reg                  blocked_q;  // the pool refused the take: FLR or zeroize
  reg  [    CNT_W-1:0] remaining_q;
  reg  [    CNT_W-1:0] count_q;
  reg  [CM_WORD_W-1:0] buf_q                                                   [0:WORDS-1];

  wire                 rec_full;
  wire                 head_valid = ~infl_empty;

  assign gnt_pop  = head_valid & head_want & ~have_grant_q & ~gnt_empty;
  assign word_pop = head_valid & have_grant_q & (remaining_q != {CNT_W{1'b0}}) & ~word_empty;

  wire collected = ~head_want | (have_grant_q & (remaining_q == {CNT_W{1'b0}}));
  wire finish = head_valid & collected & ~rec_full;

  assign infl_pop        = finish;
  assign grant_pop_valid = gnt_pop;
  assign grant_pop_func  = head_func;
  assign grant_pop_words = head_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_grant_q <= 1'b0;
      blocked_q    <= 1'b0;
      remaining_q  <= {CNT_W{1'b0}};
      count_q      <= {CNT_W{1'b0}};
    end else begin
      if (finish) begin
        have_grant_q <= 1'b0;
        blocked_q    <= 1'b0;
        count_q      <= {CNT_W{1'b0}};
      end else begin
        if (gnt_pop) begin
          have_grant_q <= 1'b1;
          blocked_q    <= gnt_blocked;
          remaining_q  <= gnt_words;
        end
        if (word_pop) begin
          remaining_q <= remaining_q - 1'b1;
          if (!word_head[CM_WORD_W]) begin
            count_q <= count_q + 1'b1;
          end
        end
      end
    end
  end

  // Good words are packed from the bottom; bad ones leave no gap.
  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_buf
      localparam [CNT_W-1:0] SLOT = g;

      always @(posedge clk) begin
        if (word_pop && !word_head[CM_WORD_W] && (count_q == SLOT)) begin
          buf_q[g] <= word_head[CM_WORD_W-1:0];
        end
      end
    end
  endgenerate

  // WORD CREDITS
  wire [CREDIT_W-1:0] credit_take = req_fire ? {2'b00, job_words} : {CREDIT_W{1'b0}};
  wire [CREDIT_W-1:0] credit_back = (gnt_pop ? {2'b00, head_words - gnt_words} : {CREDIT_W{1'b0}})
      + {{(CREDIT_W - 1) {1'b0}}, word_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= WFIFO_DEPTH[CREDIT_W-1:0];
    end else begin
      credit_q <= credit_q - credit_take + credit_back;
    end
  end

  // RECORD
  wire [WORDS*CM_WORD_W-1:0] rec_words;

  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_rec
      localparam [CNT_W-1:0] SLOT = g;

      assign rec_words[g*CM_WORD_W+:CM_WORD_W] = (SLOT < count_q) ? buf_q[g] : {CM_WORD_W{1'b0}};
    end
  endgenerate

  wire [7:0] rec_bytes = {2'b00, count_q, 2'b00};
  wire [CM_DW_W-1:0] rec_hdr = cm_cpl_payload_hdr(
      rec_bytes, sfe_src_state, head_busy, head_expired, head_reset | blocked_q, cnd_kat_ok
  );

  wire [REC_W-1:0] rec_push_data = {
    head_func,
    head_rid,
    head_tag,
    head_tc,
    head_attr,
    head_la,
    head_bc,
    head_len,
    rec_words,
    rec_hdr
  };

  wire rec_empty;
  wire [REC_W-1:0] rec;
  wire rec_pop;

  cm_fifo #(
      .WIDTH(REC_W),
      .DEPTH(2),
      .AW   (1)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (finish),
      .push_data(rec_push_data),
      .pop      (rec_pop),
      .pop_data (rec),
      .full     (rec_full),
      .empty    (rec_empty),
      .count    ()
  );

  wire [CM_FUNC_W-1:0] rec_func = rec[REC_W-1-:CM_FUNC_W];
  wire [CM_RID_W-1:0] rec_rid = rec[DATA_W+CM_RR_RID_LO+:CM_RID_W];
  wire [CM_TAG_W-1:0] rec_tag = rec[DATA_W+CM_RR_TAG_LO+:CM_TAG_W];
  wire [CM_TC_W-1:0] rec_tc = rec[DATA_W+CM_RR_TC_LO+:CM_TC_W];
  wire [CM_ATTR_W-1:0] rec_attr = rec[DATA_W+CM_RR_ATTR_LO+:CM_ATTR_W];
  wire [CM_LA_W-1:0] rec_la = rec[DATA_W+CM_RR_LA_LO+:CM_LA_W];
  wire [CM_BC_W-1:0] rec_bc = rec[DATA_W+CM_RR_BC_LO+:CM_BC_W];
  wire [CM_RD_LEN_W-1:0] rec_len = rec[DATA_W+CM_RR_LEN_LO+:CM_RD_LEN_W];
  wire [DATA_W-1:0] rec_payload = rec[DATA_W-1:0];  // header in DW 0
  wire rec_busy = rec_payload[CM_EH_BUSY];
  wire rec_expired = rec_payload[CM_EH_EXPIRED];

  // DESCRIPTOR
  wire [CM_BEAT_W-1:0] desc = cm_cpl_desc(
      rec_func, rec_rid, rec_tag, rec_tc, rec_attr, CM_CPL_SC, rec_la, rec_bc, rec_len, rec_expired
  );

  // OUTPUT BEATS
  reg [2:0] beat_q;  // 0 descriptor, then payload beats
  // Only the beat count bits of the rounded length are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] len_round = {1'b0, rec_len} + 6'd3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] last_beat = len_round[4:2];

  reg out_valid_q;
  reg out_sop_q;
  reg out_eop_q;
  reg [CM_BEAT_W-1:0] out_data_q;
  reg [CM_FUNC_W-1:0] out_func_q;
  reg out_busy_q;
  reg out_expired_q;

  wire load_last = (beat_q == last_beat);
  wire out_load = ~rec_empty & (~out_valid_q | txa_hrt_ready);
  reg [CM_BEAT_W-1:0] payload_beat;

  always @(*) begin
    case (beat_q)
      3'd1: payload_beat = rec_payload[0*CM_BEAT_W+:CM_BEAT_W];
      3'd2: payload_beat = rec_payload[1*CM_BEAT_W+:CM_BEAT_W];
      3'd3: payload_beat = rec_payload[2*CM_BEAT_W+:CM_BEAT_W];
      default: payload_beat = rec_payload[3*CM_BEAT_W+:CM_BEAT_W];
    endcase
  end

  assign rec_pop = out_load & load_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= 3'd0;
      out_valid_q   <= 1'b0;
      out_sop_q     <= 1'b0;
      out_eop_q     <= 1'b0;
      out_data_q    <= {CM_BEAT_W{1'b0}};
      out_func_q    <= 6'd0;
      out_busy_q    <= 1'b0;
      out_expired_q <= 1'b0;
    end else if (out_load) begin
      out_data_q    <= (beat_q == 3'd0) ? desc : payload_beat;
      beat_q        <= load_last ? 3'd0 : beat_q + 3'd1;
      out_valid_q   <= 1'b1;
      out_sop_q     <= (beat_q == 3'd0);
      out_eop_q     <= load_last;
      out_func_q    <= rec_func;
      out_busy_q    <= rec_busy;
      out_expired_q <= rec_expired;
    end else if (txa_hrt_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign hrt_txa_valid = out_valid_q;
  assign hrt_txa_sop   = out_sop_q;
  assign hrt_txa_eop   = out_eop_q;
  assign hrt_txa_data  = out_data_q;

  assign done_valid    = out_valid_q & txa_hrt_ready & out_eop_q;
  assign done_func     = out_func_q;
  assign done_busy     = out_busy_q;
  assign done_expired  = out_expired_q;

endmodule
