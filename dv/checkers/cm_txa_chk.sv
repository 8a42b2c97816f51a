module cm_txa_chk #(
    parameter MAX_BEATS = 8,
    parameter PORTS = 5,
    parameter EXP = 2,
    parameter PST = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tx_valid,
    input logic                 tx_ready,
    input logic                 tx_sop,
    input logic                 tx_eop,
    input logic [        127:0] tx_data,
    input logic [    PORTS-1:0] in_valid,
    input logic [    PORTS-1:0] in_ready,
    input logic [    PORTS-1:0] in_sop,
    input logic [    PORTS-1:0] in_eop,
    input logic [PORTS*128-1:0] in_data,
    input logic [          2:0] posted_valid,
    input logic [          2:0] posted_ready,
    input logic [          2:0] posted_sop,
    input logic [          2:0] posted_eop,
    input logic [        383:0] posted_data,
    input logic                 grant,
    input logic [          2:0] grant_port,
    input logic [    PORTS-1:0] arb_ready_q,
    input logic [    PORTS-1:0] arb_urgent_q,
    input logic                 cur_active_q,
    input logic                 cur_started_q,
    input logic                 cur_done,
    input logic                 open,
    input logic                 merge_locked_q,
    input logic [          1:0] merge_index_q,
    input logic [         32:0] bus_master_en,
    input logic [         32:0] ats_en,
    input logic [         32:0] ctl_flr_busy,
    input logic                 start,            // a first beat enters the output buffer
    input logic [          5:0] start_func,
    input logic [        127:0] start_header
);

  // TX PACKET STATE
  logic inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
    end else if (tx_valid && tx_ready) begin
      inside_q <= !tx_eop;
    end
  end

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_sop
  ) && $stable(
      tx_eop
  ) && $stable(
      tx_data
  ))
  else $error("cm_txa: TX beat changed or withdrawn before tx_ready");

  a_tx_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) inside_q |-> tx_valid)
  else $error("cm_txa: tx_valid dropped inside a TLP");

  a_tx_sop_first :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !inside_q |-> tx_sop)
  else $error("cm_txa: TLP does not start with sop");

  a_tx_sop_once :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && inside_q |-> !tx_sop)
  else $error("cm_txa: sop inside a TLP");

  // RESET
  // Checked from the second edge in reset. Flops that start from a random
  // state see no reset edge when the reset net starts low, and clear only at
  // the first clock edge.
  logic reset_held;
  initial reset_held = 1'b0;

  always @(posedge clk) begin
    reset_held <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n && reset_held) begin
      a_reset_quiet :
      assert (!tx_valid && in_ready == '0)
      else $error("cm_txa: transfer offered or taken in reset");
    end
  end

  // PRODUCER PORTS
  genvar p;
  generate
    for (p = 0; p < PORTS; p++) begin : g_in
      logic       inside_q;
      logic [3:0] beats_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inside_q <= 1'b0;
          beats_q  <= 4'd0;
        end else if (in_valid[p] && in_ready[p]) begin
          inside_q <= !in_eop[p];
          beats_q  <= in_eop[p] ? 4'd0 : beats_q + 4'd1;
        end
      end

      // The posted port loses a first beat not yet taken when its producer
      // withdraws it.
      a_in_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[p] && !in_ready[p] && (p != PST || inside_q) |=> in_valid[p] && $stable(
          in_sop[p]
      ) && $stable(
          in_eop[p]
      ) && $stable(
          in_data[128*p+:128]
      ))
      else $error("cm_txa: producer %0d withdrew or changed a beat", p);

      a_in_first_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[p] && !in_ready[p] && !inside_q |=> !in_valid[p] || $stable(
          in_sop[p]
      ) && $stable(
          in_eop[p]
      ) && $stable(
          in_data[128*p+:128]
      ))
      else $error("cm_txa: producer %0d changed a first beat before it was taken", p);

      a_in_sop :
      assert property (@(posedge clk) disable iff (!rst_n) in_valid[p] |-> (in_sop[p] == !inside_q))
      else $error("cm_txa: producer %0d sop out of place", p);

      a_in_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[p] && inside_q |-> beats_q < MAX_BEATS)
      else $error("cm_txa: producer %0d TLP longer than %0d beats", p, MAX_BEATS);
    end
  endgenerate

  // POSTED PRODUCERS
  generate
    for (p = 0; p < 3; p++) begin : g_posted
      logic inside_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inside_q <= 1'b0;
        end else if (posted_valid[p] && posted_ready[p]) begin
          inside_q <= !posted_eop[p];
        end
      end

      // The ring engine (0) and MSI-X (1) may withdraw a first beat not yet
      // taken. Invalidate completions (2) are never withdrawn.
      a_posted_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          posted_valid[p] && !posted_ready[p] && (p == 2 || inside_q) |=> posted_valid[p] && $stable(
          posted_sop[p]
      ) && $stable(
          posted_eop[p]
      ) && $stable(
          posted_data[128*p+:128]
      ))
      else $error("cm_txa: posted producer %0d withdrew or changed a beat", p);

      a_posted_first_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          posted_valid[p] && !posted_ready[p] && !inside_q |=> !posted_valid[p] || $stable(
          posted_sop[p]
      ) && $stable(
          posted_eop[p]
      ) && $stable(
          posted_data[128*p+:128]
      ))
      else $error("cm_txa: posted producer %0d changed a first beat before it was taken", p);

      // A withdrawn first beat leaves the merge free for the other producers.
      a_posted_withdraw_unlocks :
      assert property (@(posedge clk) disable iff (!rst_n)
          posted_valid[p] && !posted_ready[p] && !inside_q ##1 !posted_valid[p] |=>
          !(merge_locked_q && merge_index_q == p))
      else $error("cm_txa: posted merge still held by producer %0d after it withdrew", p);

      a_posted_sop :
      assert property (@(posedge clk) disable iff (!rst_n)
          posted_valid[p] |-> (posted_sop[p] == !inside_q))
      else $error("cm_txa: posted producer %0d sop out of place", p);

      // Once a producer has started a TLP, no other producer is served until
      // its last beat.
      a_posted_locked :
      assert property (@(posedge clk) disable iff (!rst_n)
          inside_q |-> (posted_ready & ~(3'b001 << p)) == 3'b000)
      else $error("cm_txa: posted producer served inside a TLP of producer %0d", p);
    end
  endgenerate

  // EXPIRED COMPLETIONS FIRST
  // While the expired lane has a TLP ready, no other port is granted.
  a_exp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && arb_ready_q[EXP] |-> grant_port == EXP)
  else $error("cm_txa: port %0d granted ahead of a ready expired completion", grant_port);

  // Only an expired completion takes the stream from a granted TLP, and only
  // before that TLP has started. A started TLP is followed only after its
  // last beat.
  a_overtake :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && !open |-> grant_port == EXP || arb_urgent_q[grant_port])
  else $error("cm_txa: a TLP was overtaken by one that is not an expired completion");

  a_started_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant && cur_active_q && cur_started_q |-> cur_done)
  else $error("cm_txa: a TLP was overtaken after it started");

  // REQUESTS OF FUNCTIONS THAT MAY NOT ISSUE THEM
  // A memory request (memory write, message data or translation request)
  // starts only if its function had bus mastering on and was not in FLR in
  // the cycle before, and a translation request only with ATS enable high as
  // the arbiter sees it. Completions and messages are not memory requests.
  wire start_request = start && start_header[28:24] == 5'b00000;
  wire start_xlat = start_request && !start_header[30] && start_header[11:10] == 2'b01;
  logic [32:0] master_q;
  logic [32:0] flr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_q <= '0;
      flr_q    <= '0;
    end else begin
      master_q <= bus_master_en;
      flr_q    <= ctl_flr_busy;
    end
  end

  a_start_master :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_request |-> master_q[start_func] && !flr_q[start_func])
  else $error("cm_txa: request of function %0d started with bus mastering off or in FLR", start_func);

  a_start_ats :
  assert property (@(posedge clk) disable iff (!rst_n) start_xlat |-> ats_en[start_func])
  else $error("cm_txa: translation request of function %0d started with ATS enable low", start_func);

endmodule

bind cm_txa cm_txa_chk #(
    .MAX_BEATS(BUF_DEPTH)
) u_cm_txa_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tx_valid(tx_valid),
    .tx_ready(tx_ready),
    .tx_sop(tx_sop),
    .tx_eop(tx_eop),
    .tx_data(tx_data),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_sop(in_sop),
    .in_eop(in_eop),
    .in_data(in_data),
    .posted_valid({atc_txa_inv_valid, msix_txa_valid, dma_txa_valid}),
    .posted_ready({txa_atc_inv_ready, txa_msix_ready, txa_dma_ready}),
    .posted_sop({atc_txa_inv_sop, msix_txa_sop, dma_txa_sop}),
    .posted_eop({atc_txa_inv_eop, msix_txa_eop, dma_txa_eop}),
    .posted_data({atc_txa_inv_data, msix_txa_data, dma_txa_data}),
    .grant(grant),
    .grant_port(grant_port),
    .arb_ready_q(u_arb.ready_q),
    .arb_urgent_q(u_arb.urgent),
    .cur_active_q(cur_active_q),
    .cur_started_q(cur_started_q),
    .cur_done(cur_done),
    .open(open),
    .merge_locked_q(u_pmux.locked_q),
    .merge_index_q(u_pmux.lock_index_q),
    .bus_master_en(bus_master_en),
    .ats_en(ats_en),
    .ctl_flr_busy(ctl_flr_busy),
    .start(push && beat_sop[cur_port_q]),
    .start_func(cur_func_q),
    .start_header(beat_data[cur_port_q*128+:128])
);
