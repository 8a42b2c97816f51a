`include "cm_drbg_widths.vh"

module prove_dseed_limits (
    input wire                          clk,
    input wire                          rst_n,
    input wire [    `CM_DRBG_NFUNC-1:0] flr_req,
    input wire                          seed_req_ready,
    input wire                          seed_rsp_valid,
    input wire [   `CM_DRBG_INST_W-1:0] seed_rsp_instance,
    input wire                          seed_rsp_gen,
    input wire [  `CM_DRBG_BLOCK_W-1:0] seed_rsp_data,
    input wire                          seed_rsp_last,
    input wire [`CM_DRBG_SEED_ST_W-1:0] seed_rsp_status,
    input wire [`CM_DRBG_TIMEOUT_W-1:0] dcmd_seed_timeout,
    input wire                          dseq_dseed_req_valid,
    input wire [   `CM_DRBG_INST_W-1:0] dseq_dseed_req_instance,
    input wire [    `CM_DRBG_BUF_W-1:0] dseq_dseed_sel,
    input wire                          dseq_dseed_rel_valid,
    input wire [    `CM_DRBG_BUF_W-1:0] dseq_dseed_rel_buf,
    input wire                          dkat_dseed_valid,
    input wire [  `CM_DRBG_BLOCK_W-1:0] dkat_dseed_data,
    input wire                          dkat_dseed_last,
    input wire [`CM_DRBG_SEED_ST_W-1:0] dkat_dseed_status,
    input wire                          dkat_dseed_gen,
    input wire                          dkat_busy
);

  `include "cm_drbg_defs.vh"

  localparam NF = CM_DRBG_NFUNC;
  localparam NI = CM_DRBG_NINST;
  localparam NB = CM_DRBG_NBUF;
  localparam IW = CM_DRBG_INST_W;
  localparam BW = CM_DRBG_BUF_W;
  localparam TW = CM_DRBG_TIMEOUT_W;
  localparam [IW-1:0] KAT_INST = CM_DRBG_KAT_INST[IW-1:0];
  localparam AGE_W = TW + 2;
  // Cycles from a timeout to the end of its report: the judging stage, the
  // end register and three other ends reported first.
  localparam END_SLACK = 5;

  wire                      seed_req_valid;
  wire [            IW-1:0] seed_req_instance;
  wire                      seed_req_gen;
  wire                      seed_rsp_ready;
  wire                      dseed_dseq_done_valid;
  wire [            IW-1:0] dseed_dseq_done_instance;
  wire                      dseed_dseq_done_ok;
  wire [            BW-1:0] dseed_dseq_done_buf;
  wire [CM_DRBG_SEED_W-1:0] dseed_dseq_seed;
  wire                      dseed_dkat_req_valid;
  wire                      dseed_dkat_req_gen;
  wire [            NF-1:0] dseed_flr_done;
  wire                      dseed_idle;
  wire                      dseed_stat_used;
  wire                      dseed_stat_fail;
  wire                      dseed_stat_late;

  cm_dseed dut (
      .clk(clk),
      .rst_n(rst_n),
      .flr_req(flr_req),
      .seed_req_valid(seed_req_valid),
      .seed_req_ready(seed_req_ready),
      .seed_req_instance(seed_req_instance),
      .seed_req_gen(seed_req_gen),
      .seed_rsp_valid(seed_rsp_valid),
      .seed_rsp_ready(seed_rsp_ready),
      .seed_rsp_instance(seed_rsp_instance),
      .seed_rsp_gen(seed_rsp_gen),
      .seed_rsp_data(seed_rsp_data),
      .seed_rsp_last(seed_rsp_last),
      .seed_rsp_status(seed_rsp_status),
      .dcmd_seed_timeout(dcmd_seed_timeout),
      .dseq_dseed_req_valid(dseq_dseed_req_valid),
      .dseq_dseed_req_instance(dseq_dseed_req_instance),
      .dseed_dseq_done_valid(dseed_dseq_done_valid),
      .dseed_dseq_done_instance(dseed_dseq_done_instance),
      .dseed_dseq_done_ok(dseed_dseq_done_ok),
      .dseed_dseq_done_buf(dseed_dseq_done_buf),
      .dseq_dseed_sel(dseq_dseed_sel),
      .dseed_dseq_seed(dseed_dseq_seed),
      .dseq_dseed_rel_valid(dseq_dseed_rel_valid),
      .dseq_dseed_rel_buf(dseq_dseed_rel_buf),
      .dseed_dkat_req_valid(dseed_dkat_req_valid),
      .dseed_dkat_req_gen(dseed_dkat_req_gen),
      .dkat_dseed_valid(dkat_dseed_valid),
      .dkat_dseed_data(dkat_dseed_data),
      .dkat_dseed_last(dkat_dseed_last),
      .dkat_dseed_status(dkat_dseed_status),
      .dkat_dseed_gen(dkat_dseed_gen),
      .dkat_busy(dkat_busy),
      .dseed_flr_done(dseed_flr_done),
      .dseed_idle(dseed_idle),
      .dseed_stat_used(dseed_stat_used),
      .dseed_stat_fail(dseed_stat_fail),
      .dseed_stat_late(dseed_stat_late)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  wire [NI-1:0] flr_inst = {1'b0, flr_req};
  wire port_take = seed_req_valid && seed_req_ready;
  wire take = port_take || dseed_dkat_req_valid;
  wire [IW-1:0] take_inst = dseed_dkat_req_valid ? KAT_INST : seed_req_instance;
  wire take_gen = dseed_dkat_req_valid ? dseed_dkat_req_gen : seed_req_gen;
  wire port_beat = seed_rsp_valid && seed_rsp_ready && seed_rsp_instance < KAT_INST;
  wire kat_beat = dkat_dseed_valid && dkat_busy;

  // SEQUENCER AND HOST STATE
  // A seed reported to the sequencer is held until its release or the first
  // cycle of its owner's FLR. A seed reported in that first cycle is ignored.
  reg [NB-1:0] held_q;
  reg [IW-1:0] owner_q[0:NB-1];
  reg [NF-1:0] flr_q;
  reg [NF-1:0] flr_seen_done_q;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q          <= {NB{1'b0}};
      flr_q           <= {NF{1'b0}};
      flr_seen_done_q <= {NF{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        owner_q[b] <= {IW{1'b0}};
      end
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        if (flr_inst[owner_q[b]] || (dseq_dseed_rel_valid && dseq_dseed_rel_buf == b)) begin
          held_q[b] <= 1'b0;
        end
      end
      if (dseed_dseq_done_valid && dseed_dseq_done_ok && !flr_inst[dseed_dseq_done_instance]) begin
        held_q[dseed_dseq_done_buf]  <= 1'b1;
        owner_q[dseed_dseq_done_buf] <= dseed_dseq_done_instance;
      end
      flr_q <= flr_req;
      flr_seen_done_q <= flr_req & (flr_seen_done_q | dseed_flr_done);
    end
  end

  // The sequencer releases only a seed it holds, and the host lowers an FLR
  // request only after the unit reported it done.
  always @(*) begin
    if (started) begin
      assume ((flr_q & ~flr_req & ~flr_seen_done_q) == {NF{1'b0}});
    end
    if (dseq_dseed_rel_valid) begin
      assume (held_q[dseq_dseed_rel_buf]);
    end
  end

  // REQUESTS SEEN AT THE PORTS
  // A request is asked from its take until its last beat with its
  // generation bit is taken, its end is reported or its timeout has passed.
  // A live request also ends on a beat that breaks the answer's shape. It is
  // live from its take until its end is reported or an FLR of its instance,
  // unless an FLR met it while it was shown and not yet taken.
  reg [NI-1:0] asked_q;
  reg [NI-1:0] live_q;
  reg [NI-1:0] asked_gen_q;
  reg [NI-1:0] gen_known_q;
  reg [AGE_W-1:0] age_q[0:NI-1];
  reg [TW-1:0] limit_q[0:NI-1];
  reg [1:0] beats_q[0:NI-1];  // matching answer beats, in order
  reg [NI-1:0] answered_q;  // a whole answer of three OK beats
  reg [NI-1:0] malformed_q;
  reg shown_cancelled_q;
  reg [3:0] kat_idle_q;

  wire take_cancelled = shown_cancelled_q || flr_inst[take_inst];
  integer i;

  function automatic [AGE_W-1:0] older;
    input [AGE_W-1:0] age;
    begin
      older = (&age) ? age : age + 1'b1;
    end
  endfunction

  // Answer beats are counted from the take, its own cycle included
  reg [NI-1:0] beat_hit;
  reg [NI-1:0] beat_last;
  reg [NI-1:0] beat_ok;
  reg [NI-1:0] fresh;
  reg [NI-1:0] beat_live;
  reg [NI-1:0] beat_third;

  always @(*) begin
    for (i = 0; i < NI; i = i + 1) begin
      fresh[i] = take && take_inst == i;
      if (i == KAT_INST) begin
        beat_hit[i]  = kat_beat && dkat_dseed_gen == (fresh[i] ? take_gen : asked_gen_q[i]);
        beat_last[i] = dkat_dseed_last;
        beat_ok[i]   = dkat_dseed_status == CM_DRBG_SEED_OK;
      end else begin
        beat_hit[i] = port_beat && seed_rsp_instance == i &&
            seed_rsp_gen == (fresh[i] ? take_gen : asked_gen_q[i]);
        beat_last[i] = seed_rsp_last;
        beat_ok[i] = seed_rsp_status == CM_DRBG_SEED_OK;
      end
      beat_hit[i]   = beat_hit[i] && (fresh[i] || asked_q[i]);
      beat_live[i]  = fresh[i] ? !take_cancelled : live_q[i];
      beat_third[i] = !fresh[i] && beats_q[i] == 2'd2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q           <= {NI{1'b0}};
      live_q            <= {NI{1'b0}};
      asked_gen_q       <= {NI{1'b0}};
      gen_known_q       <= {NI{1'b0}};
      answered_q        <= {NI{1'b0}};
      malformed_q       <= {NI{1'b0}};
      shown_cancelled_q <= 1'b0;
      kat_idle_q        <= 4'd0;
      for (i = 0; i < NI; i = i + 1) begin
        age_q[i]   <= {AGE_W{1'b0}};
        limit_q[i] <= {TW{1'b0}};
        beats_q[i] <= 2'd0;
      end
    end else begin
      for (i = 0; i < NI; i = i + 1) begin
        age_q[i] <= older(age_q[i]);
        if (i != KAT_INST && age_q[i] >= {2'b00, limit_q[i]}) begin
          asked_q[i] <= 1'b0;
        end
        if (flr_inst[i] || (dseed_dseq_done_valid && dseed_dseq_done_instance == i)) begin
          live_q[i] <= 1'b0;
        end
        if (dseed_dseq_done_valid && dseed_dseq_done_instance == i) begin
          asked_q[i] <= 1'b0;
        end
      end

      if (seed_req_valid && !seed_req_ready) begin
        shown_cancelled_q <= shown_cancelled_q || flr_inst[seed_req_instance];
      end else begin
        shown_cancelled_q <= 1'b0;
      end

      if (take) begin
        asked_q[take_inst]     <= 1'b1;
        live_q[take_inst]      <= !take_cancelled;
        asked_gen_q[take_inst] <= take_gen;
        gen_known_q[take_inst] <= 1'b1;
        age_q[take_inst]       <= {AGE_W{1'b0}};
        limit_q[take_inst]     <= dcmd_seed_timeout;
      end

      // A whole answer is three OK beats with the last flag on the third
      for (i = 0; i < NI; i = i + 1) begin
        if (fresh[i]) begin
          beats_q[i]     <= {1'b0, beat_hit[i]};
          answered_q[i]  <= 1'b0;
          malformed_q[i] <= beat_hit[i] && (!beat_ok[i] || beat_last[i]);
        end else if (beat_hit[i]) begin
          beats_q[i] <= beats_q[i] + 2'd1;
          answered_q[i] <= beats_q[i] == 2'd2;
          malformed_q[i] <= malformed_q[i] || !beat_ok[i] || beat_last[i] != (beats_q[i] == 2'd2);
        end
        if (beat_hit[i] && (beat_last[i] || (beat_live[i] && (!beat_ok[i] || beat_third[i])))) begin
          asked_q[i] <= 1'b0;
        end
      end

      if (!live_q[KAT_INST] || dkat_busy) begin
        kat_idle_q <= 4'd0;
      end else if (!(&kat_idle_q)) begin
        kat_idle_q <= kat_idle_q + 4'd1;
      end
    end
  end

  function automatic [3:0] ones;
    input [NI+NB-1:0] bits;
    integer n;
    begin
      ones = 4'd0;
      for (n = 0; n < NI + NB; n = n + 1) begin
        ones = ones + {3'd0, bits[n]};
      end
    end
  endfunction

  wire [NI-1:0] ended_late;
  genvar g;
  genvar h;
  generate
    for (g = 0; g < NI; g = g + 1) begin : g_inst
      if (g == KAT_INST) begin : g_kat
        assign ended_late[g] = 1'b0;
      end else begin : g_port
        assign ended_late[g] = live_q[g] && age_q[g] > {2'b00, limit_q[g]} + END_SLACK;
      end
    end
  endgenerate

  // PORT STATE
  reg          req_hold_q;
  reg [IW-1:0] req_inst_q;
  reg          req_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_hold_q <= 1'b0;
      req_inst_q <= {IW{1'b0}};
      req_gen_q  <= 1'b0;
    end else begin
      req_hold_q <= seed_req_valid && !seed_req_ready;
      req_inst_q <= seed_req_instance;
      req_gen_q  <= seed_req_gen;
    end
  end

  // UNIT STATE
  // Every buffer is tied to the request register and to the requests seen
  // at the ports in every cycle, which makes the properties inductive.
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_OPEN = 3'd2;
  localparam [2:0] ST_DONE_OK = 3'd3;
  localparam [2:0] ST_DONE_FAIL = 3'd4;
  localparam [2:0] ST_FULL = 3'd5;
  localparam [2:0] ST_CANCELLED = 3'd6;
  localparam [2:0] ST_DRAINING = 3'd7;

  wire [NB-1:0] buf_bad;
  wire [NB*NI-1:0] binds_live;  // a buffer that stands for a live request
  wire [NB*NI-1:0] binds_drain;
  wire [NB*NI-1:0] binds_any;  // a request outstanding in the unit's sense

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_buf
      wire [2:0] state = dut.buf_state_q[g];
      wire [IW-1:0] inst = dut.buf_inst_q[g];
      wire gen = dut.buf_gen_q[g];
      wire [1:0] beat = dut.buf_beat_q[g];
      wire [TW-1:0] timer = dut.buf_timer_q[g];
      wire kat = inst == KAT_INST;
      wire asked = asked_q[inst];
      wire live = live_q[inst];
      wire [AGE_W-1:0] age = age_q[inst];
      wire [TW-1:0] limit = limit_q[inst];
      wire pending = dut.beat_valid_s1 && !dut.beat_foreign_s1 && dut.beat_inst_s1 == inst &&
          dut.beat_gen_s1 == gen;
      wire third = beat == 2'd2;
      wire pending_ok = dut.beat_status_s1 == CM_DRBG_SEED_OK;
      wire ending = pending && (dut.beat_last_s1 || !pending_ok || third);
      wire timed = age <= {2'b00, limit} && timer == limit - age[TW-1:0];
      wire reserved = state == ST_WAIT || state == ST_CANCELLED;
      wire reported = dseed_dseq_done_valid && dseed_dseq_done_buf == g;

      assign buf_bad[g] =
          (state != ST_FREE && inst >= NI) ||
          (reserved && !(dut.req_valid_q && dut.req_buf_q == g && dut.req_inst_q == inst &&
                         dut.req_gen_q == gen && !asked && !live)) ||
          (state == ST_CANCELLED && kat) ||
          (state == ST_OPEN && !(live && gen_known_q[inst] && gen == asked_gen_q[inst] &&
                                 asked == !ending && (kat || timed) && beat != 2'd3 &&
                                 beats_q[inst] == beat + {1'b0, pending} &&
                                 answered_q[inst] == (pending && third) &&
                                 malformed_q[inst] ==
                                 (pending && (!pending_ok || dut.beat_last_s1 != third)))) ||
          (state == ST_DONE_OK && !(live && !asked && answered_q[inst] && !malformed_q[inst])) ||
          (state == ST_DONE_FAIL && !(live && (kat || !asked))) ||
          (state == ST_DRAINING && !(!live && !kat && gen == asked_gen_q[inst] &&
                                     (!asked || (timed && !(pending && dut.beat_last_s1))))) ||
          (state == ST_FULL && !((held_q[g] && owner_q[g] == inst) ||
                                 (reported && dseed_dseq_done_ok &&
                                  dseed_dseq_done_instance == inst))) ||
          (state != ST_FULL && held_q[g]) ||
          (reported && dseed_dseq_done_ok && !(state == ST_FULL && !held_q[g])) ||
          (reported && !dseed_dseq_done_ok && state != ST_FREE) ||
          (reported && inst != dseed_dseq_done_instance && state != ST_FREE);

      for (h = 0; h < NI; h = h + 1) begin : g_inst
        assign binds_live[g*NI+h] = inst == h &&
            (state == ST_OPEN || state == ST_DONE_OK || state == ST_DONE_FAIL);
        assign binds_drain[g*NI+h] = inst == h && state == ST_DRAINING;
        assign binds_any[g*NI+h] = inst == h && state != ST_FREE && state != ST_FULL;
      end
    end
  endgenerate

  // Cycles an ended request has waited for its report
  reg [1:0] wait_q[0:NB-1];
  wire [NB-1:0] wait_bad;

  generate
    for (g = 0; g < NB; g = g + 1) begin : g_wait
      wire [2:0] state = dut.buf_state_q[g];
      wire [IW-1:0] inst = dut.buf_inst_q[g];
      wire ended = state == ST_DONE_OK || state == ST_DONE_FAIL;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[g] <= 2'd0;
        end else if (!ended) begin
          wait_q[g] <= 2'd0;
        end else if (wait_q[g] != 2'd3) begin
          wait_q[g] <= wait_q[g] + 2'd1;
        end
      end

      assign wait_bad[g] = ended && (inst == KAT_INST ?
          kat_idle_q > {2'b00, wait_q[g]} + 4'd1 :
          age_q[inst] > {2'b00, limit_q[inst]} + {3'd0, wait_q[g]} + 1'b1);
    end
  endgenerate

  // Buffers of one instance, at most one outstanding
  reg [NI-1:0] live_bound;
  reg [NI-1:0] drain_bound;
  reg [NI-1:0] twice;
  reg [NI-1:0] seen;
  integer n;

  always @(*) begin
    live_bound = {NI{1'b0}};
    drain_bound = {NI{1'b0}};
    twice = {NI{1'b0}};
    seen = {NI{1'b0}};
    for (n = 0; n < NB; n = n + 1) begin
      live_bound = live_bound | binds_live[n*NI+:NI];
      drain_bound = drain_bound | binds_drain[n*NI+:NI];
      twice = twice | (seen & binds_any[n*NI+:NI]);
      seen = seen | binds_any[n*NI+:NI];
    end
  end

  reg [NI-1:0] inst_bad;

  always @(*) begin
    for (i = 0; i < NI; i = i + 1) begin
      inst_bad[i] =
          (live_q[i] && !live_bound[i] &&
           !(dseed_dseq_done_valid && dseed_dseq_done_instance == i)) ||
          (asked_q[i] && !live_q[i] && !drain_bound[i]) ||
          ((asked_q[i] || live_q[i]) && !gen_known_q[i]) ||
          (gen_known_q[i] && dut.req_valid_q && dut.req_inst_q == i ?
               dut.req_gen_q == asked_gen_q[i] || dut.gen_q[i] != asked_gen_q[i] :
               gen_known_q[i] && dut.gen_q[i] == asked_gen_q[i]);
    end
  end

  wire unit_ok =
      (dut.req_valid_q || !shown_cancelled_q) &&
      (!dut.req_valid_q || dut.req_kat_q == (dut.req_inst_q == KAT_INST)) &&
      (!dut.req_valid_q || (dut.req_inst_q < NI && dut.gen_q[dut.req_inst_q] != dut.req_gen_q)) &&
      (!dut.req_valid_q || dut.buf_state_q[dut.req_buf_q] == ST_WAIT ||
       dut.buf_state_q[dut.req_buf_q] == ST_CANCELLED) &&
      (!dut.req_valid_q ||
       shown_cancelled_q == (dut.buf_state_q[dut.req_buf_q] == ST_CANCELLED)) &&
      (!dut.beat_valid_s1 ||
       dut.beat_kat_s1 == (dut.beat_inst_s1 == KAT_INST && !dut.beat_foreign_s1)) &&
      (!dseed_dseq_done_valid ||
       (live_q[dseed_dseq_done_instance] && !seen[dseed_dseq_done_instance])) &&
      twice == {NI{1'b0}};

  always @(posedge clk) begin
    if (rst_n) begin
      dseed_inv_buffers : assert (buf_bad == {NB{1'b0}});
      dseed_inv_requests : assert (inst_bad == {NI{1'b0}});
      dseed_inv_unit : assert (unit_ok);
      dseed_inv_wait : assert (wait_bad == {NB{1'b0}});
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      dseed_sizes : assert (NI == NF + 1 && KAT_INST == NF);
      if (req_hold_q) begin
        dseed_hold :
        assert (seed_req_valid && seed_req_instance == req_inst_q && seed_req_gen == req_gen_q);
      end
      if (seed_req_valid) begin
        dseed_port_inst : assert (seed_req_instance < KAT_INST);
      end
      if (take) begin
        dseed_one : assert (!asked_q[take_inst] && !live_q[take_inst]);
        if (gen_known_q[take_inst]) begin
          dseed_gen : assert (take_gen != asked_gen_q[take_inst]);
        end
      end
      dseed_four : assert (ones({asked_q | live_q, held_q}) <= NB);
      if (dseed_dseq_done_valid) begin
        dseed_done_live : assert (live_q[dseed_dseq_done_instance]);
      end
      if (dseed_dseq_done_valid && dseed_dseq_done_ok) begin
        dseed_owner : assert (!held_q[dseed_dseq_done_buf]);
        dseed_match :
        assert (answered_q[dseed_dseq_done_instance] && !malformed_q[dseed_dseq_done_instance]);
      end
      dseed_ends : assert (ended_late == {NI{1'b0}});
      dseed_kat_ends : assert (!live_q[KAT_INST] || kat_idle_q <= END_SLACK);
      if (dkat_busy) begin
        dseed_kat_quiet : assert (!seed_rsp_ready);
      end
    end
  end

endmodule
