// WHOLE RESPONSES
// The beats of one response never interleave with another's at the port, an
// ABORTED beat only ends a started response of an instance in FLR, and a
// beat waits unchanged until taken. Every FIFO entry leaves once: to the port
// in push order, to the self-test, or discarded when its instance enters FLR
// while it is queued, and the free pulses equal the pushes.
module cm_formal_drsp_sva #(
    parameter NFUNC = 33,
    parameter KAT_INST = 33,
    parameter DEPTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic [NFUNC-1:0] flr_req,
    input logic             rsp_valid,
    input logic             rsp_ready,
    input logic [    127:0] rsp_data,
    input logic [      5:0] rsp_instance,
    input logic [      7:0] rsp_tag,
    input logic             rsp_last,
    input logic [      2:0] rsp_status,
    input logic             dseq_drsp_valid,
    input logic [    127:0] dseq_drsp_data,
    input logic [      5:0] dseq_drsp_instance,
    input logic [      7:0] dseq_drsp_tag,
    input logic             dseq_drsp_last,
    input logic [      2:0] dseq_drsp_status,
    input logic             drsp_dseq_free,
    input logic             dcmd_drsp_valid,
    input logic             drsp_dcmd_ready,
    input logic [      5:0] dcmd_drsp_instance,
    input logic [      7:0] dcmd_drsp_tag,
    input logic [      2:0] dcmd_drsp_status,
    input logic             drsp_dkat_valid,
    input logic [    127:0] drsp_dkat_data,
    input logic             drsp_dkat_last,
    input logic [      2:0] drsp_dkat_status,
    input logic [NFUNC-1:0] drsp_flr_done,
    input logic             drsp_idle
);

  localparam logic [2:0] ST_OK = 3'd0;
  localparam logic [2:0] ST_ABORTED = 3'd4;

  typedef struct packed {
    logic [127:0] data;
    logic [5:0]   inst;
    logic [7:0]   tag;
    logic         last;
    logic [2:0]   status;
  } beat_t;

  wire [63:0] flr_ext = 64'(flr_req);
  wire push = dseq_drsp_valid;
  wire take = rsp_valid && rsp_ready;
  wire refusal_take = dcmd_drsp_valid && drsp_dcmd_ready;
  wire beat_t pushed =
  '{dseq_drsp_data, dseq_drsp_instance, dseq_drsp_tag, dseq_drsp_last, dseq_drsp_status}
  ;
  wire beat_t shown = '{rsp_data, rsp_instance, rsp_tag, rsp_last, rsp_status};
  wire beat_t refused = '{128'd0, dcmd_drsp_instance, dcmd_drsp_tag, 1'b1, dcmd_drsp_status};

  // NEIGHBOUR AND PORT STATE
  int outstanding;
  logic push_open;
  logic [5:0] push_inst;
  logic [7:0] push_tag;
  logic [NFUNC-1:0] flr_q;
  logic [NFUNC-1:0] flr_seen_done;
  logic port_open;
  logic [5:0] port_inst;
  logic [7:0] port_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding   <= 0;
      push_open     <= 1'b0;
      push_inst     <= '0;
      push_tag      <= '0;
      flr_q         <= '0;
      flr_seen_done <= '0;
      port_open     <= 1'b0;
      port_inst     <= '0;
      port_tag      <= '0;
    end else begin
      outstanding <= outstanding + int'(push) - int'(drsp_dseq_free);
      if (push) begin
        push_open <= !dseq_drsp_last;
        push_inst <= dseq_drsp_instance;
        push_tag  <= dseq_drsp_tag;
      end else if (flr_ext[push_inst]) begin
        push_open <= 1'b0;
      end
      flr_q <= flr_req;
      flr_seen_done <= flr_req & (flr_seen_done | drsp_flr_done);
      if (take) begin
        port_open <= !rsp_last;
        port_inst <= rsp_instance;
        port_tag  <= rsp_tag;
      end
    end
  end

  // REFERENCE QUEUES
  // Entries in push order until freed, entries owed to the port, and
  // refusals taken and not yet shown. Each cycle the free pulse retires the
  // oldest entry first, so the entry it names is past the FLR marks.
  beat_t queued[$];
  logic cut[$];
  beat_t owed[$];
  beat_t refusals[$];
  logic kat_stray;
  logic port_stray;
  logic lost;

  always_ff @(posedge clk or negedge rst_n) begin
    beat_t oldest;
    logic  oldest_cut;
    logic  kat_seen;
    if (!rst_n) begin
      queued.delete();
      cut.delete();
      owed.delete();
      refusals.delete();
      kat_stray  <= 1'b0;
      port_stray <= 1'b0;
    end else begin
      kat_seen = 1'b0;
      if (drsp_dseq_free && queued.size() != 0) begin
        oldest = queued.pop_front();
        oldest_cut = cut.pop_front();
        if (oldest.inst == 6'(KAT_INST)) begin
          kat_seen = drsp_dkat_valid && drsp_dkat_data == oldest.data &&
              drsp_dkat_last == oldest.last && drsp_dkat_status == oldest.status;
        end else if (!oldest_cut) begin
          owed.push_back(oldest);
        end
      end
      kat_stray <= drsp_dkat_valid && !kat_seen;

      foreach (cut[n]) begin
        if (flr_ext[queued[n].inst]) cut[n] = 1'b1;
      end
      if (push) begin
        queued.push_back(pushed);
        cut.push_back(1'b0);
      end

      port_stray <= 1'b0;
      if (take && rsp_status != ST_ABORTED) begin
        if (owed.size() != 0 && owed[0] == shown) begin
          void'(owed.pop_front());
        end else if (refusals.size() != 0 && refusals[0] == shown) begin
          void'(refusals.pop_front());
        end else begin
          port_stray <= 1'b1;
        end
      end else if (take && !port_open) begin
        if (refusals.size() != 0 && refusals[0] == shown) begin
          void'(refusals.pop_front());
        end else begin
          port_stray <= 1'b1;
        end
      end
      if (refusal_take) begin
        refusals.push_back(refused);
      end
    end
  end

  assign lost = owed.size() != 0 || refusals.size() != 0;

  // NEIGHBOUR RULES
  a_drsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> outstanding < DEPTH || drsp_dseq_free)
  else $error("cm_drsp: entry pushed without a credit");

  a_drsp_push_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> !flr_ext[dseq_drsp_instance] && dseq_drsp_status != ST_ABORTED &&
      (dseq_drsp_last || dseq_drsp_status == ST_OK) &&
      (!push_open || flr_ext[push_inst] ||
       (dseq_drsp_instance == push_inst && dseq_drsp_tag == push_tag)))
  else
    $error(
        "cm_drsp: entry of instance %0d tag %0d breaks the push rules",
        dseq_drsp_instance,
        dseq_drsp_tag
    );

  a_drsp_refusal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcmd_drsp_valid && !drsp_dcmd_ready |=> dcmd_drsp_valid && $stable(
      {dcmd_drsp_instance, dcmd_drsp_tag, dcmd_drsp_status}
  ))
  else $error("cm_drsp: refusal withdrawn or changed before it was taken");

  a_drsp_flr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (flr_q & ~flr_req & ~flr_seen_done) == '0)
  else $error("cm_drsp: FLR request lowered before the unit was done");

  // PORT
  a_drsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      shown
  ))
  else $error("cm_drsp: response beat withdrawn or changed before it was taken");

  a_drsp_ok_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_last |-> rsp_status == ST_OK)
  else $error("cm_drsp: status %0d on a beat that is not the last", rsp_status);

  a_drsp_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && port_open |-> rsp_instance == port_inst && rsp_tag == port_tag)
  else
    $error(
        "cm_drsp: beat of instance %0d tag %0d inside a response of instance %0d tag %0d",
        rsp_instance,
        rsp_tag,
        port_inst,
        port_tag
    );

  a_drsp_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && rsp_status == ST_ABORTED |-> rsp_last && rsp_data == '0 &&
      (!port_open || flr_ext[rsp_instance]))
  else $error("cm_drsp: ABORTED beat of instance %0d outside its FLR", rsp_instance);

  // ENTRIES
  a_drsp_once_port :
  assert property (@(posedge clk) disable iff (!rst_n) !port_stray)
  else $error("cm_drsp: beat on the port that is neither the next entry owed nor a refusal");

  a_drsp_once_kat :
  assert property (@(posedge clk) disable iff (!rst_n) !kat_stray)
  else $error("cm_drsp: self-test beat that is not the entry freed with it");

  a_drsp_free :
  assert property (@(posedge clk) disable iff (!rst_n) drsp_dseq_free |-> outstanding != 0)
  else $error("cm_drsp: entry freed that was never pushed");

  a_drsp_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      drsp_idle |-> outstanding == int'(drsp_dseq_free) && !lost)
  else
    $error(
        "cm_drsp: idle with %0d entries not freed, %0d beats owed, %0d refusals owed",
        outstanding,
        owed.size(),
        refusals.size()
    );

endmodule

bind cm_drsp cm_formal_drsp_sva u_cm_formal_drsp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flr_req(flr_req),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp_data(rsp_data),
    .rsp_instance(rsp_instance),
    .rsp_tag(rsp_tag),
    .rsp_last(rsp_last),
    .rsp_status(rsp_status),
    .dseq_drsp_valid(dseq_drsp_valid),
    .dseq_drsp_data(dseq_drsp_data),
    .dseq_drsp_instance(dseq_drsp_instance),
    .dseq_drsp_tag(dseq_drsp_tag),
    .dseq_drsp_last(dseq_drsp_last),
    .dseq_drsp_status(dseq_drsp_status),
    .drsp_dseq_free(drsp_dseq_free),
    .dcmd_drsp_valid(dcmd_drsp_valid),
    .drsp_dcmd_ready(drsp_dcmd_ready),
    .dcmd_drsp_instance(dcmd_drsp_instance),
    .dcmd_drsp_tag(dcmd_drsp_tag),
    .dcmd_drsp_status(dcmd_drsp_status),
    .drsp_dkat_valid(drsp_dkat_valid),
    .drsp_dkat_data(drsp_dkat_data),
    .drsp_dkat_last(drsp_dkat_last),
    .drsp_dkat_status(drsp_dkat_status),
    .drsp_flr_done(drsp_flr_done),
    .drsp_idle(drsp_idle)
);

// SEED REQUEST LIMITS
// At most one request per instance and four in all are outstanding at the
// port, a seed buffer is never given out twice, a seed is reported only for a
// live request of its instance after a whole answer with its generation bit,
// and every request ends within its timeout and a few cycles of reporting.
module cm_formal_dseed_sva #(
    parameter NFUNC = 33,
    parameter KAT_INST = 33,
    parameter NBUF = 4,
    parameter END_SLACK = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic [NFUNC-1:0] flr_req,
    input logic             seed_req_valid,
    input logic             seed_req_ready,
    input logic [      5:0] seed_req_instance,
    input logic             seed_req_gen,
    input logic             seed_rsp_valid,
    input logic             seed_rsp_ready,
    input logic [      5:0] seed_rsp_instance,
    input logic             seed_rsp_gen,
    input logic             seed_rsp_last,
    input logic [      1:0] seed_rsp_status,
    input logic [     15:0] dcmd_seed_timeout,
    input logic             dseed_dseq_done_valid,
    input logic [      5:0] dseed_dseq_done_instance,
    input logic             dseed_dseq_done_ok,
    input logic [      1:0] dseed_dseq_done_buf,
    input logic             dseq_dseed_rel_valid,
    input logic [      1:0] dseq_dseed_rel_buf,
    input logic             dseed_dkat_req_valid,
    input logic             dseed_dkat_req_gen,
    input logic             dkat_dseed_valid,
    input logic             dkat_dseed_last,
    input logic [      1:0] dkat_dseed_status,
    input logic             dkat_dseed_gen,
    input logic             dkat_busy,
    input logic [NFUNC-1:0] dseed_flr_done
);

  localparam int NINST = NFUNC + 1;
  localparam logic [1:0] SEED_OK = 2'd0;

  wire [NINST-1:0] flr_inst = {1'b0, flr_req};
  wire port_take = seed_req_valid && seed_req_ready;
  wire take = port_take || dseed_dkat_req_valid;
  wire [5:0] take_inst = dseed_dkat_req_valid ? 6'(KAT_INST) : seed_req_instance;
  wire take_gen = dseed_dkat_req_valid ? dseed_dkat_req_gen : seed_req_gen;
  wire port_beat = seed_rsp_valid && seed_rsp_ready && seed_rsp_instance < 6'(KAT_INST);
  wire kat_beat = dkat_dseed_valid && dkat_busy;

  // SEQUENCER AND HOST STATE
  // A seed reported in the first cycle of its owner's FLR is never held.
  logic [NBUF-1:0] held;
  logic [5:0] owner[NBUF];
  logic [NFUNC-1:0] flr_q;
  logic [NFUNC-1:0] flr_seen_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      flr_q <= '0;
      flr_seen_done <= '0;
      for (int b = 0; b < NBUF; b++) owner[b] <= '0;
    end else begin
      for (int b = 0; b < NBUF; b++) begin
        if (flr_inst[owner[b]] || (dseq_dseed_rel_valid && dseq_dseed_rel_buf == 2'(b))) begin
          held[b] <= 1'b0;
        end
      end
      if (dseed_dseq_done_valid && dseed_dseq_done_ok && !flr_inst[dseed_dseq_done_instance]) begin
        held[dseed_dseq_done_buf]  <= 1'b1;
        owner[dseed_dseq_done_buf] <= dseed_dseq_done_instance;
      end
      flr_q <= flr_req;
      flr_seen_done <= flr_req & (flr_seen_done | dseed_flr_done);
    end
  end

  // REQUESTS SEEN AT THE PORTS
  // The rules are those of the proof: asked until the last beat with the
  // request's generation bit, the end report or the timeout, and live until
  // the end report or an FLR unless an FLR met it before it was taken.
  logic [NINST-1:0] asked;
  logic [NINST-1:0] live;
  logic [NINST-1:0] asked_gen;
  logic [NINST-1:0] gen_known;
  logic [NINST-1:0] answered;
  logic [NINST-1:0] malformed;
  int               age                                                     [NINST];
  int               limit                                                   [NINST];
  int               beats                                                   [NINST];
  logic             shown_cancelled;
  int               kat_idle;

  wire              take_cancelled = shown_cancelled || flr_inst[take_inst];

  always_ff @(posedge clk or negedge rst_n) begin
    logic fresh, hit, last, ok, live_now;
    int count;
    if (!rst_n) begin
      asked <= '0;
      live <= '0;
      asked_gen <= '0;
      gen_known <= '0;
      answered <= '0;
      malformed <= '0;
      shown_cancelled <= 1'b0;
      kat_idle <= 0;
      for (int i = 0; i < NINST; i++) begin
        age[i]   <= 0;
        limit[i] <= 0;
        beats[i] <= 0;
      end
    end else begin
      for (int i = 0; i < NINST; i++) begin
        age[i] <= age[i] + 1;
        if (i != KAT_INST && age[i] >= limit[i]) asked[i] <= 1'b0;
        if (flr_inst[i] || (dseed_dseq_done_valid && dseed_dseq_done_instance == 6'(i))) begin
          live[i] <= 1'b0;
        end
        if (dseed_dseq_done_valid && dseed_dseq_done_instance == 6'(i)) asked[i] <= 1'b0;
      end

      if (seed_req_valid && !seed_req_ready) begin
        shown_cancelled <= shown_cancelled || flr_inst[seed_req_instance];
      end else begin
        shown_cancelled <= 1'b0;
      end

      if (take) begin
        asked[take_inst]     <= 1'b1;
        live[take_inst]      <= !take_cancelled;
        asked_gen[take_inst] <= take_gen;
        gen_known[take_inst] <= 1'b1;
        age[take_inst]       <= 0;
        limit[take_inst]     <= int'(dcmd_seed_timeout);
      end

      // Answer beats count from the take, its own cycle included
      for (int i = 0; i < NINST; i++) begin
        fresh = take && take_inst == 6'(i);
        if (i == KAT_INST) begin
          hit  = kat_beat && dkat_dseed_gen == (fresh ? take_gen : asked_gen[i]);
          last = dkat_dseed_last;
          ok   = dkat_dseed_status == SEED_OK;
        end else begin
          hit = port_beat && seed_rsp_instance == 6'(i) &&
              seed_rsp_gen == (fresh ? take_gen : asked_gen[i]);
          last = seed_rsp_last;
          ok = seed_rsp_status == SEED_OK;
        end
        hit = hit && (fresh || asked[i]);
        live_now = fresh ? !take_cancelled : live[i];
        count = fresh ? 0 : beats[i];
        if (fresh) begin
          answered[i]  <= 1'b0;
          malformed[i] <= 1'b0;
          beats[i]     <= 0;
        end
        if (hit) begin
          beats[i]     <= count + 1;
          answered[i]  <= count == 2;
          malformed[i] <= (!fresh && malformed[i]) || !ok || last != (count == 2);
          if (last || (live_now && (!ok || count == 2))) asked[i] <= 1'b0;
        end
      end

      kat_idle <= (live[KAT_INST] && !dkat_busy) ? kat_idle + 1 : 0;
    end
  end

  // NEIGHBOUR RULES
  a_dseed_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseq_dseed_rel_valid |-> held[dseq_dseed_rel_buf])
  else $error("cm_dseed: seed buffer %0d released without a seed held in it", dseq_dseed_rel_buf);

  a_dseed_flr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (flr_q & ~flr_req & ~flr_seen_done) == '0)
  else $error("cm_dseed: FLR request lowered before the unit was done");

  // PORT
  a_dseed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_req_valid && !seed_req_ready |=> seed_req_valid && $stable(
      {seed_req_instance, seed_req_gen}
  ))
  else $error("cm_dseed: seed request withdrawn or changed before it was taken");

  a_dseed_port_inst :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_req_valid |-> seed_req_instance < 6'(KAT_INST))
  else $error("cm_dseed: seed request for instance %0d on the port", seed_req_instance);

  a_dseed_kat_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dkat_busy |-> !seed_rsp_ready)
  else $error("cm_dseed: seed answers taken during the self-test");

  // REQUESTS
  a_dseed_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> !asked[take_inst] && !live[take_inst])
  else $error("cm_dseed: second seed request of instance %0d outstanding", take_inst);

  a_dseed_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && gen_known[take_inst] |-> take_gen != asked_gen[take_inst])
  else $error("cm_dseed: generation bit of instance %0d did not flip", take_inst);

  a_dseed_four :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      asked | live
  ) + $countones(
      held
  ) <= NBUF)
  else $error("cm_dseed: more seed requests and held seeds than buffers");

  // ENDS AND BUFFERS
  a_dseed_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseed_dseq_done_valid |-> live[dseed_dseq_done_instance])
  else
    $error(
        "cm_dseed: end reported for instance %0d with no live request", dseed_dseq_done_instance
    );

  a_dseed_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseed_dseq_done_valid && dseed_dseq_done_ok |-> !held[dseed_dseq_done_buf])
  else $error("cm_dseed: seed buffer %0d given out again before its release", dseed_dseq_done_buf);

  a_dseed_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      dseed_dseq_done_valid && dseed_dseq_done_ok |->
      answered[dseed_dseq_done_instance] && !malformed[dseed_dseq_done_instance])
  else
    $error(
        "cm_dseed: seed of instance %0d reported without a whole answer", dseed_dseq_done_instance
    );

  for (genvar i = 0; i < NINST; i++) begin : g_inst
    if (i != KAT_INST) begin : g_port
      a_dseed_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
          live[i] |-> age[i] <= limit[i] + END_SLACK)
      else
        $error(
            "cm_dseed: seed request of instance %0d still live %0d cycles after its take", i, age[i]
        );
    end
  end

  a_dseed_kat_ends :
  assert property (@(posedge clk) disable iff (!rst_n) live[KAT_INST] |-> kat_idle <= END_SLACK)
  else $error("cm_dseed: self-test seed request still live after the self-test ended");

endmodule

bind cm_dseed cm_formal_dseed_sva u_cm_formal_dseed_sva (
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
    .seed_rsp_last(seed_rsp_last),
    .seed_rsp_status(seed_rsp_status),
    .dcmd_seed_timeout(dcmd_seed_timeout),
    .dseed_dseq_done_valid(dseed_dseq_done_valid),
    .dseed_dseq_done_instance(dseed_dseq_done_instance),
    .dseed_dseq_done_ok(dseed_dseq_done_ok),
    .dseed_dseq_done_buf(dseed_dseq_done_buf),
    .dseq_dseed_rel_valid(dseq_dseed_rel_valid),
    .dseq_dseed_rel_buf(dseq_dseed_rel_buf),
    .dseed_dkat_req_valid(dseed_dkat_req_valid),
    .dseed_dkat_req_gen(dseed_dkat_req_gen),
    .dkat_dseed_valid(dkat_dseed_valid),
    .dkat_dseed_last(dkat_dseed_last),
    .dkat_dseed_status(dkat_dseed_status),
    .dkat_dseed_gen(dkat_dseed_gen),
    .dkat_busy(dkat_busy),
    .dseed_flr_done(dseed_flr_done)
);
