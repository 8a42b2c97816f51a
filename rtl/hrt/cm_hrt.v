// Held-read tracker: answers entropy-window reads from the pools, holding them while pools are empty.
`include "cm_widths.vh"

module cm_hrt (
    input wire clk,
    input wire rst_n,

    // RX decode
    input  wire                    rxd_hrt_valid,
    output wire                    hrt_rxd_ready,
    input  wire [  `CM_FUNC_W-1:0] rxd_hrt_func,
    input  wire [   `CM_RID_W-1:0] rxd_hrt_rid,
    input  wire [   `CM_TAG_W-1:0] rxd_hrt_tag,
    input  wire [    `CM_TC_W-1:0] rxd_hrt_tc,
    input  wire [  `CM_ATTR_W-1:0] rxd_hrt_attr,
    input  wire [`CM_RD_LEN_W-1:0] rxd_hrt_len,
    input  wire [    `CM_LA_W-1:0] rxd_hrt_la,
    input  wire [    `CM_BC_W-1:0] rxd_hrt_bc,
    input  wire [  `CM_TIME_W-1:0] rxd_hrt_arrival,
    input  wire [  `CM_TIME_W-1:0] rxd_time,

    // pool manager
    output wire                             hrt_pool_req_valid,
    input  wire                             pool_hrt_req_ready,
    output wire [           `CM_FUNC_W-1:0] hrt_pool_req_func,
    output wire [                      3:0] hrt_pool_req_words,
    input  wire                             pool_hrt_gnt_valid,
    input  wire [                      3:0] pool_hrt_gnt_words,
    input  wire                             pool_hrt_gnt_blocked,
    input  wire                             pool_hrt_word_valid,
    input  wire [                     31:0] pool_hrt_word_data,
    input  wire                             pool_hrt_word_bad,
    input  wire [            `CM_NFUNC-1:0] pool_hrt_nonempty,
    input  wire [`CM_NFUNC*`CM_LEVEL_W-1:0] pool_hrt_level,
    output wire [            `CM_NFUNC-1:0] hrt_pool_wait,
    output wire [            `CM_NFUNC-1:0] hrt_pool_claim,
    output reg                              hrt_pool_act_valid,
    output reg  [           `CM_FUNC_W-1:0] hrt_pool_act_func,

    // TX arbiter
    output wire                  hrt_txa_valid,
    input  wire                  txa_hrt_ready,
    output wire                  hrt_txa_sop,
    output wire                  hrt_txa_eop,
    output wire [`CM_BEAT_W-1:0] hrt_txa_data,
    output wire                  hrt_txa_exp_valid,
    input  wire                  txa_hrt_exp_ready,
    output wire                  hrt_txa_exp_sop,
    output wire                  hrt_txa_exp_eop,
    output wire [`CM_BEAT_W-1:0] hrt_txa_exp_data,

    // health
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,
    input wire                             cnd_kat_ok,

    // function control
    input  wire [`CM_NFUNC-1:0] ctl_flr_busy,
    output reg  [`CM_NFUNC-1:0] hrt_flr_done,

    // register bus
    input  wire                  rb_valid,
    input  wire                  rb_write,
    input  wire [`CM_FUNC_W-1:0] rb_func,
    input  wire [          15:0] rb_addr,
    input  wire [          31:0] rb_wdata,
    input  wire [           3:0] rb_be,
    output wire                  hrt_rb_hit,
    output wire [          31:0] hrt_rb_rdata
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // FIFO fill counts are left open on purpose.
  /* verilator lint_off PINCONNECTEMPTY */

  localparam NF = CM_NFUNC;
  localparam LW = CM_HRT_LIMIT_W;
  localparam META_W = CM_RR_W;
  localparam ARR_W = CM_FUNC_W + CM_TIME_W + META_W;

  // Job record: {words, func, read record, flags}
  localparam JOB_RESET = 0;
  localparam JOB_EXPIRED = 1;
  localparam JOB_BUSY = 2;
  localparam JOB_WANT = 3;
  localparam JOB_META_LO = 4;
  localparam JOB_FUNC_LO = JOB_META_LO + META_W;
  localparam JOB_WORDS_LO = JOB_FUNC_LO + CM_FUNC_W;
  localparam JOB_WORDS_W = 4;
  localparam JOB_W = JOB_WORDS_LO + JOB_WORDS_W;
  localparam INSIDE_W = 6;
  localparam CLAIM_W = CM_LEVEL_W;

  integer f;

  // REGISTERED INPUTS
  reg [NF-1:0] nonempty_q;
  reg [NF-1:0] flr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= {NF{1'b0}};
      flr_q      <= {NF{1'b0}};
    end else begin
      nonempty_q <= pool_hrt_nonempty;
      flr_q      <= ctl_flr_busy;
    end
  end

  // ARRIVAL QUEUE
  wire             arr_full;
  wire             arr_empty;
  wire [ARR_W-1:0] arr;
  wire             arr_go;

  assign hrt_rxd_ready = ~arr_full;

  wire rxd_fire = rxd_hrt_valid & ~arr_full;

  cm_fifo #(
      .WIDTH(ARR_W),
      .DEPTH(4),
      .AW   (2)
  ) u_arr_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rxd_fire),
      .push_data({
        rxd_hrt_func,
        rxd_hrt_arrival,
        rxd_hrt_rid,
        rxd_hrt_tag,
        rxd_hrt_tc,
        rxd_hrt_attr,
        rxd_hrt_la,
        rxd_hrt_bc,
        rxd_hrt_len
      }),
      .pop(arr_go),
      .pop_data(arr),
      .full(arr_full),
      .empty(arr_empty),
      .count()
  );

  wire [CM_FUNC_W-1:0] arr_func = arr[ARR_W-1-:CM_FUNC_W];
  wire [CM_TIME_W-1:0] arr_arrival = arr[META_W+:CM_TIME_W];
  wire [META_W-1:0] arr_meta = arr[META_W-1:0];
  wire [CM_RD_LEN_W-1:0] arr_len = arr_meta[CM_RR_LEN_LO+:CM_RD_LEN_W];

  // PER-FUNCTION STATE
  reg [LW-1:0] held_q[0:NF-1];  // entries waiting
  reg [INSIDE_W-1:0] inside_q[0:NF-1];  // reads taken, completion not yet sent
  reg [CLAIM_W-1:0] claimed_q[0:NF-1];  // words asked by requests not yet settled
  wire [NF*LW-1:0] limit_flat;
  reg [NF*LW-1:0] held_flat;
  reg [NF-1:0] want_q;  // request pushed last cycle, not yet in claimed_q
  reg [3:0] want_words_q;
  reg [CLAIM_W-1:0] claimed_next[0:NF-1];
  reg [LW-1:0] held_up[0:NF-1];
  reg [LW-1:0] held_down[0:NF-1];
  reg [LW-1:0] held_down2[0:NF-1];
  reg [LW-1:0] held_next[0:NF-1];
  reg [NF-1:0] above_q;  // pool level above claimed_q
  reg [NF-1:0] avail;  // pool holds words that no request has claimed yet
  reg [NF-1:0] wake_ok;

  // Every request claims the words it asks for until two cycles after its
  // grant, which covers the lag of the pool's level. The pool serves requests
  // in order, so a read that finds its level above the claims always gets a
  // word, and a read that does not waits rather than completing empty.
  // The level is compared with the claims on their way into the flops, so the
  // pick starts from above_q and not from the comparator.
  always @(*) begin
    for (f = 0; f < NF; f = f + 1) begin
      held_flat[f*LW+:LW] = held_q[f];
      avail[f] = nonempty_q[f] & ~want_q[f] & above_q[f];
      wake_ok[f] = avail[f] & ~flr_q[f];
    end
  end

  genvar g;
  generate
    for (g = 0; g < NF; g = g + 1) begin : g_wait
      assign hrt_pool_wait[g]  = (held_q[g] != {LW{1'b0}});
      assign hrt_pool_claim[g] = hrt_pool_wait[g] | want_q[g] | (claimed_q[g] != {CLAIM_W{1'b0}});
    end
  endgenerate

  // ENTRIES
  wire                 free_any;
  wire                 pick_ready;
  wire                 pick_valid;
  wire [CM_FUNC_W-1:0] pick_func;
  wire [   META_W-1:0] pick_meta;
  wire                 pick_expired;
  wire                 pick_reset;
  wire                 pick_want;
  wire                 alloc_valid;
  wire                 lane_ready;
  wire                 lane_valid;
  wire [CM_FUNC_W-1:0] lane_func;
  wire [   META_W-1:0] lane_meta;
  wire                 lane_reset;

  cm_hrt_entries #(
      .META_W(META_W)
  ) u_entries (
      .clk          (clk),
      .rst_n        (rst_n),
      .rxd_time     (rxd_time),
      .flr_q        (flr_q),
      .wake_ok      (wake_ok),
      .empty_q      (~nonempty_q),
      .alloc_valid  (alloc_valid),
      .alloc_func   (arr_func),
      .alloc_arrival(arr_arrival),
      .alloc_meta   (arr_meta),
      .free_any     (free_any),
      .pick_ready   (pick_ready),
      .pick_valid   (pick_valid),
      .pick_func    (pick_func),
      .pick_meta    (pick_meta),
      .pick_expired (pick_expired),
      .pick_reset   (pick_reset),
      .pick_want    (pick_want),
      .lane_ready   (lane_ready),
      .lane_valid   (lane_valid),
      .lane_func    (lane_func),
      .lane_meta    (lane_meta),
      .lane_reset   (lane_reset)
  );

  // EXPIRED-READ LANE
  wire                 lane_full;
  wire                 lane_fire = lane_valid & lane_ready;
  wire                 exp_done_valid;
  wire [CM_FUNC_W-1:0] exp_done_func;

  assign lane_ready = ~lane_full;

  cm_hrt_exp u_exp (
      .clk              (clk),
      .rst_n            (rst_n),
      .push             (lane_fire),
      .push_func        (lane_func),
      .push_meta        (lane_meta),
      .push_reset       (lane_reset),
      .full             (lane_full),
      .sfe_src_state    (sfe_src_state),
      .cnd_kat_ok       (cnd_kat_ok),
      .hrt_txa_exp_valid(hrt_txa_exp_valid),
      .txa_hrt_exp_ready(txa_hrt_exp_ready),
      .hrt_txa_exp_sop  (hrt_txa_exp_sop),
      .hrt_txa_exp_eop  (hrt_txa_exp_eop),
      .hrt_txa_exp_data (hrt_txa_exp_data),
      .done_valid       (exp_done_valid),
      .done_func        (exp_done_func)
  );

  // ARRIVAL DECISION
  wire arr_valid = ~arr_empty;
  wire arr_multi = (arr_len != {{(CM_RD_LEN_W - 1) {1'b0}}, 1'b1});
  // A new read is served at once only when no older read of its function waits
  wire arr_nonempty = avail[arr_func] & (held_q[arr_func] == {LW{1'b0}});
  wire arr_flr = flr_q[arr_func];
  wire arr_room = free_any & (held_q[arr_func] < limit_flat[arr_func*LW+:LW]);
  wire arr_hold = arr_multi & ~arr_nonempty & ~arr_flr & arr_room;
  wire arr_busy = arr_multi & ~arr_nonempty & ~arr_flr & ~arr_room;
  wire arr_reset = arr_multi & ~arr_nonempty & arr_flr;

  // JOBS
  // An entry pick takes the job slot ahead of a new arrival; an arrival that
  // goes into an entry needs no slot.
  wire job_full;
  wire job_empty;
  wire [JOB_W-1:0] job;
  wire job_pop;

  assign pick_ready = ~job_full;

  wire pick_fire = pick_valid & pick_ready;
  wire arr_job_fire = arr_valid & ~arr_hold & ~job_full & ~pick_valid;

  assign alloc_valid = arr_valid & arr_hold;
  assign arr_go = alloc_valid | arr_job_fire;

  wire arr_want = arr_multi & arr_nonempty;

  wire job_push = pick_fire | arr_job_fire;
  wire [CM_FUNC_W-1:0] job_push_func = pick_fire ? pick_func : arr_func;
  // A read of 16 DW asks for 15 words, which the 4-bit difference gives
  wire [JOB_WORDS_W-1:0] job_push_words =
      (pick_fire ? pick_meta[CM_RR_LEN_LO+:JOB_WORDS_W] : arr_len[JOB_WORDS_W-1:0]) - 1'b1;
  // The job keeps its word count, so the pool request leaves no subtraction
  // between the job slot and the request valid.
  wire [JOB_W-1:0] job_push_data = pick_fire ?
      {job_push_words, pick_func, pick_meta, pick_want, 1'b0, pick_expired, pick_reset} :
      {job_push_words, arr_func, arr_meta, arr_want, arr_busy, 1'b0, arr_reset};
  wire job_push_want = pick_fire ? pick_want : arr_want;

  cm_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2),
      .AW   (1)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_push_data),
      .pop      (job_pop),
      .pop_data (job),
      .full     (job_full),
      .empty    (job_empty),
      .count    ()
  );

  wire [CM_FUNC_W-1:0] job_func = job[JOB_FUNC_LO+:CM_FUNC_W];
  wire [   META_W-1:0] job_meta = job[JOB_META_LO+:META_W];

  // COMPLETIONS
  wire                 grant_pop_valid;
  wire [CM_FUNC_W-1:0] grant_pop_func;
  wire [          3:0] grant_pop_words;
  wire                 done_valid;
  wire [CM_FUNC_W-1:0] done_func;
  wire                 done_busy;
  wire                 done_expired;

  cm_hrt_cpl u_cpl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (~job_empty),
      .job_ready           (job_pop),
      .job_func            (job_func),
      .job_rid             (job_meta[CM_RR_RID_LO+:CM_RID_W]),
      .job_tag             (job_meta[CM_RR_TAG_LO+:CM_TAG_W]),
      .job_tc              (job_meta[CM_RR_TC_LO+:CM_TC_W]),
      .job_attr            (job_meta[CM_RR_ATTR_LO+:CM_ATTR_W]),
      .job_la              (job_meta[CM_RR_LA_LO+:CM_LA_W]),
      .job_bc              (job_meta[CM_RR_BC_LO+:CM_BC_W]),
      .job_len             (job_meta[CM_RR_LEN_LO+:CM_RD_LEN_W]),
      .job_words           (job[JOB_WORDS_LO+:JOB_WORDS_W]),
      .job_want            (job[JOB_WANT]),
      .job_busy            (job[JOB_BUSY]),
      .job_expired         (job[JOB_EXPIRED]),
      .job_reset           (job[JOB_RESET]),
      .hrt_pool_req_valid  (hrt_pool_req_valid),
      .pool_hrt_req_ready  (pool_hrt_req_ready),
      .hrt_pool_req_func   (hrt_pool_req_func),
      .hrt_pool_req_words  (hrt_pool_req_words),
      .pool_hrt_gnt_valid  (pool_hrt_gnt_valid),
      .pool_hrt_gnt_words  (pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_word_valid (pool_hrt_word_valid),
      .pool_hrt_word_data  (pool_hrt_word_data),
      .pool_hrt_word_bad   (pool_hrt_word_bad),
      .sfe_src_state       (sfe_src_state),
      .cnd_kat_ok          (cnd_kat_ok),
      .grant_pop_valid     (grant_pop_valid),
      .grant_pop_func      (grant_pop_func),
      .grant_pop_words     (grant_pop_words),
      .done_valid          (done_valid),
      .done_func           (done_func),
      .done_busy           (done_busy),
      .done_expired        (done_expired),
      .hrt_txa_valid       (hrt_txa_valid),
      .txa_hrt_ready       (txa_hrt_ready),
      .hrt_txa_sop         (hrt_txa_sop),
      .hrt_txa_eop         (hrt_txa_eop),
      .hrt_txa_data        (hrt_txa_data)
  );

  // COUNTS
  wire [       NF-1:0] one = {{(NF - 1) {1'b0}}, 1'b1};
  wire [       NF-1:0] alloc_dec = alloc_valid ? one << arr_func : {NF{1'b0}};
  wire [       NF-1:0] pick_dec = pick_fire ? one << pick_func : {NF{1'b0}};
  wire [       NF-1:0] rxd_dec = rxd_fire ? one << rxd_hrt_func : {NF{1'b0}};
  wire [       NF-1:0] lane_dec = lane_fire ? one << lane_func : {NF{1'b0}};
  wire [       NF-1:0] done_dec = done_valid ? one << done_func : {NF{1'b0}};
  wire [       NF-1:0] exp_done_dec = exp_done_valid ? one << exp_done_func : {NF{1'b0}};
  wire [       NF-1:0] want_dec = (job_push && job_push_want) ? one << job_push_func : {NF{1'b0}};

  // A claim is added one cycle late, to keep the pick out of the counter's
  // adder, and avail covers that cycle through want_q. It is released two
  // cycles after its grant is taken.
  reg                  release1_q;
  reg  [CM_FUNC_W-1:0] release1_func_q;
  reg  [          3:0] release1_words_q;
  reg                  release2_q;
  reg  [CM_FUNC_W-1:0] release2_func_q;
  reg  [          3:0] release2_words_q;
  wire [       NF-1:0] release_dec = release2_q ? one << release2_func_q : {NF{1'b0}};

  // The allocation, pick and lane decisions all come late in the cycle, so
  // every count they can lead to is formed from held_q alone and they only
  // select one.
  always @(*) begin
    for (f = 0; f < NF; f = f + 1) begin
      held_up[f]    = held_q[f] + {{(LW - 1) {1'b0}}, 1'b1};
      held_down[f]  = held_q[f] - {{(LW - 1) {1'b0}}, 1'b1};
      held_down2[f] = held_q[f] - {{(LW - 2) {1'b0}}, 2'd2};
      case ({
        alloc_dec[f], pick_dec[f], lane_dec[f]
      })
        3'b100: held_next[f] = held_up[f];
        3'b001, 3'b010, 3'b111: held_next[f] = held_down[f];
        3'b011: held_next[f] = held_down2[f];
        default: held_next[f] = held_q[f];
      endcase
    end
  end

  always @(*) begin
    for (f = 0; f < NF; f = f + 1) begin
      claimed_next[f] = claimed_q[f] +
          (want_q[f] ? {{(CLAIM_W - 4) {1'b0}}, want_words_q} : {CLAIM_W{1'b0}}) -
          (release_dec[f] ? {{(CLAIM_W - 4) {1'b0}}, release2_words_q} : {CLAIM_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < NF; f = f + 1) begin
        held_q[f]    <= {LW{1'b0}};
        inside_q[f]  <= {INSIDE_W{1'b0}};
        claimed_q[f] <= {CLAIM_W{1'b0}};
      end
      above_q            <= {NF{1'b0}};
      want_q             <= {NF{1'b0}};
      want_words_q       <= 4'd0;
      release1_q         <= 1'b0;
      release1_func_q    <= 6'd0;
      release1_words_q   <= 4'd0;
      release2_q         <= 1'b0;
      release2_func_q    <= 6'd0;
      release2_words_q   <= 4'd0;
      hrt_flr_done       <= {NF{1'b0}};
      hrt_pool_act_valid <= 1'b0;
      hrt_pool_act_func  <= 6'd0;
    end else begin
      for (f = 0; f < NF; f = f + 1) begin
        held_q[f] <= held_next[f];
        inside_q[f] <= inside_q[f] + {{(INSIDE_W - 1) {1'b0}}, rxd_dec[f]} -
            {{(INSIDE_W - 1) {1'b0}}, done_dec[f]} - {{(INSIDE_W - 1) {1'b0}}, exp_done_dec[f]};
        claimed_q[f] <= claimed_next[f];
        above_q[f] <= pool_hrt_level[f*CM_LEVEL_W+:CM_LEVEL_W] > claimed_next[f];
        hrt_flr_done[f] <= (inside_q[f] == {INSIDE_W{1'b0}});
      end
      want_q             <= want_dec;
      want_words_q       <= job_push_words;
      release1_q         <= grant_pop_valid;
      release1_func_q    <= grant_pop_func;
      release1_words_q   <= grant_pop_words;
      release2_q         <= release1_q;
      release2_func_q    <= release1_func_q;
      release2_words_q   <= release1_words_q;
      hrt_pool_act_valid <= arr_go & arr_multi;
      hrt_pool_act_func  <= arr_func;
    end
  end

  // STATISTICS EVENTS
  // Both lanes can finish a completion in the same cycle. The main lane's
  // event goes first and the expired lane's waits one cycle; each lane
  // finishes at most every other cycle, so the waiting one is never overrun.
  reg                 lane_event_q;
  reg [CM_FUNC_W-1:0] lane_func_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_event_q <= 1'b0;
      lane_func_q  <= {CM_FUNC_W{1'b0}};
    end else begin
      lane_event_q <= exp_done_valid && done_valid;
      if (exp_done_valid) begin
        lane_func_q <= exp_done_func;
      end
    end
  end

  wire issue_lane = lane_event_q || (exp_done_valid && !done_valid);
  wire event_valid = done_valid || issue_lane;
  wire [CM_FUNC_W-1:0] event_func = done_valid ? done_func : lane_event_q ? lane_func_q : exp_done_func;
  wire event_busy = done_valid && done_busy;
  wire event_expired = done_valid ? done_expired : 1'b1;

  // REGISTERS
  cm_hrt_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_func     (rb_func),
      .rb_addr     (rb_addr),
      .rb_wdata    (rb_wdata),
      .rb_be       (rb_be),
      .hrt_rb_hit  (hrt_rb_hit),
      .hrt_rb_rdata(hrt_rb_rdata),
      .flr_q       (flr_q),
      .held_flat   (held_flat),
      .done_valid  (event_valid),
      .done_func   (event_func),
      .done_busy   (event_busy),
      .done_expired(event_expired),
      .limit_flat  (limit_flat)
  );

endmodule
