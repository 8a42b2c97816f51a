// Assertions on the held-read tracker's handshakes and entry bookkeeping.
module cm_hrt_chk (
    input logic clk,
    input logic rst_n,
    input logic done_valid,

    input logic        rxd_hrt_valid,
    input logic        hrt_rxd_ready,
    input logic [73:0] rxd_fields,

    input logic       hrt_pool_req_valid,
    input logic       pool_hrt_req_ready,
    input logic [5:0] hrt_pool_req_func,
    input logic [3:0] hrt_pool_req_words,
    input logic       gnt_pop,
    input logic [3:0] gnt_words,
    input logic [3:0] head_words,
    input logic [5:0] credit,

    input logic         hrt_txa_valid,
    input logic         txa_hrt_ready,
    input logic         hrt_txa_sop,
    input logic         hrt_txa_eop,
    input logic [127:0] hrt_txa_data,

    input logic         alloc_valid,
    input logic [  5:0] alloc_func,
    input logic [131:0] held_flat,
    input logic [131:0] limit_flat,
    input logic [ 31:0] entry_valid,
    input logic [ 31:0] entry_taken,
    input logic [ 31:0] entry_freed,
    input logic [ 31:0] entry_pick_freed,
    input logic [ 31:0] entry_lane_freed,
    input logic [ 32:0] hrt_pool_wait,
    input logic [ 32:0] hrt_pool_claim,

    input logic         hrt_txa_exp_valid,
    input logic         txa_hrt_exp_ready,
    input logic         hrt_txa_exp_sop,
    input logic         hrt_txa_exp_eop,
    input logic [127:0] hrt_txa_exp_data,
    input logic         exp_done_valid,
    input logic         lane_event_q
);

  localparam NF = 33;

  // HANDSHAKES
  a_rxd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_hrt_valid && !hrt_rxd_ready |=> rxd_hrt_valid && $stable(
      rxd_fields
  ))
  else $error("cm_hrt: RX decode request changed before it was taken");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_pool_req_valid && !pool_hrt_req_ready |=>
      hrt_pool_req_valid && $stable(
      hrt_pool_req_func
  ) && $stable(
      hrt_pool_req_words
  ))
  else $error("cm_hrt: pool request dropped or changed while stalled");

  a_req_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_pool_req_valid |-> hrt_pool_req_func < NF && hrt_pool_req_words != 4'd0)
  else $error("cm_hrt: pool request for no words or no function");

  a_gnt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_pop |-> gnt_words <= head_words)
  else $error("cm_hrt: grant larger than the request");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= 6'd32)
  else $error("cm_hrt: word credits out of range");

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_txa_valid && !txa_hrt_ready |=>
      hrt_txa_valid && $stable(
      hrt_txa_sop
  ) && $stable(
      hrt_txa_eop
  ) && $stable(
      hrt_txa_data
  ))
  else $error("cm_hrt: TX beat dropped or changed while stalled");

  // PACKET FRAMING
  logic in_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (hrt_txa_valid && txa_hrt_ready) begin
      in_packet_q <= !hrt_txa_eop;
    end
  end

  a_tx_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) in_packet_q |-> hrt_txa_valid)
  else $error("cm_hrt: gap inside a TX packet");

  a_tx_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_txa_valid |-> hrt_txa_sop == !in_packet_q)
  else $error("cm_hrt: sop out of place");

  a_tx_desc_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_txa_valid && hrt_txa_sop |-> !hrt_txa_eop)
  else $error("cm_hrt: completion without payload");

  // ENTRIES
  function automatic int held_of(input logic [131:0] flat, input int f);
    return int'(flat[f*4+:4]);
  endfunction

  function automatic int held_sum(input logic [131:0] flat);
    int s = 0;
    for (int f = 0; f < NF; f++) s += int'(flat[f*4+:4]);
    return s;
  endfunction

  a_alloc_limit :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> held_of(
      held_flat, int'(alloc_func)
  ) < held_of(
      limit_flat, int'(alloc_func)
  ))
  else $error("cm_hrt: entry taken beyond the function's limit");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_taken & entry_valid) == 32'd0 && $onehot0(
      entry_taken
  ))
  else $error("cm_hrt: entry taken twice");

  // The normal pick and the expired lane may each free one entry in a cycle,
  // never the same one.
  a_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_freed & ~entry_valid) == 32'd0 && $onehot0(
      entry_pick_freed
  ) && $onehot0(
      entry_lane_freed
  ) && (entry_pick_freed & entry_lane_freed) == 32'd0)
  else $error("cm_hrt: completion for an entry that is not held");

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum(
      held_flat
  ) == $countones(
      entry_valid
  ))
  else $error("cm_hrt: per-function entry counts disagree with the entries");

  generate
    for (genvar f = 0; f < NF; f++) begin : g_func
      a_limit_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          limit_flat[f*4+:4] >= 4'd1 && limit_flat[f*4+:4] <= 4'd8 && held_flat[f*4+:4] <= 4'd8)
      else $error("cm_hrt: limit or entry count of function %0d out of range", f);

      a_wait_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          hrt_pool_wait[f] == (held_flat[f*4+:4] != 4'd0))
      else $error("cm_hrt: hrt_pool_wait of function %0d wrong", f);
    end
  endgenerate

  // The statistics pipeline relies on completions ending two cycles apart
  a_done_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("cm_hrt: completions ended in consecutive cycles");

  a_exp_done_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) exp_done_valid |=> !exp_done_valid)
  else $error("cm_hrt: expired-lane completions ended in consecutive cycles");

  // An expired-lane event held back a cycle is counted before the next one
  a_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_event_q |-> !done_valid && !exp_done_valid)
  else $error("cm_hrt: completion event lost");

  // CLAIMS
  // The pool refuses ring takes only while it sees a claim, so every take
  // request of a read must be covered by one.
  a_request_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_pool_req_valid |-> hrt_pool_claim[hrt_pool_req_func])
  else $error("cm_hrt: take request of function %0d without a claim", hrt_pool_req_func);

  a_wait_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) (hrt_pool_wait & ~hrt_pool_claim) == '0)
  else $error("cm_hrt: held read waiting without a claim");

  // EXPIRED LANE
  a_exp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_txa_exp_valid && !txa_hrt_exp_ready |=> hrt_txa_exp_valid && $stable(
      hrt_txa_exp_sop
  ) && $stable(
      hrt_txa_exp_eop
  ) && $stable(
      hrt_txa_exp_data
  ))
  else $error("cm_hrt: expired-lane beat changed before it was taken");

  a_exp_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrt_txa_exp_valid && hrt_txa_exp_sop |-> hrt_txa_exp_data[65])
  else $error("cm_hrt: expired lane sent a completion without the expired flag");

endmodule

bind cm_hrt cm_hrt_chk u_cm_hrt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .done_valid(done_valid),
    .rxd_hrt_valid(rxd_hrt_valid),
    .hrt_rxd_ready(hrt_rxd_ready),
    .rxd_fields({
      rxd_hrt_func,
      rxd_hrt_rid,
      rxd_hrt_tag,
      rxd_hrt_tc,
      rxd_hrt_attr,
      rxd_hrt_len,
      rxd_hrt_la,
      rxd_hrt_bc,
      rxd_hrt_arrival
    }),
    .hrt_pool_req_valid(hrt_pool_req_valid),
    .pool_hrt_req_ready(pool_hrt_req_ready),
    .hrt_pool_req_func(hrt_pool_req_func),
    .hrt_pool_req_words(hrt_pool_req_words),
    .gnt_pop(u_cpl.gnt_pop),
    .gnt_words(u_cpl.gnt_words),
    .head_words(u_cpl.head_words),
    .credit(u_cpl.credit_q),
    .hrt_txa_valid(hrt_txa_valid),
    .txa_hrt_ready(txa_hrt_ready),
    .hrt_txa_sop(hrt_txa_sop),
    .hrt_txa_eop(hrt_txa_eop),
    .hrt_txa_data(hrt_txa_data),
    .alloc_valid(alloc_valid),
    .alloc_func(arr_func),
    .held_flat(held_flat),
    .limit_flat(limit_flat),
    .entry_valid(u_entries.valid_q),
    .entry_taken(u_entries.taken),
    .entry_freed(u_entries.freed),
    .entry_pick_freed(u_entries.pick_fire ? u_entries.pick_vec : 32'd0),
    .entry_lane_freed(u_entries.lane_fire ? u_entries.lane_vec : 32'd0),
    .hrt_pool_wait(hrt_pool_wait),
    .hrt_pool_claim(hrt_pool_claim),
    .hrt_txa_exp_valid(hrt_txa_exp_valid),
    .txa_hrt_exp_ready(txa_hrt_exp_ready),
    .hrt_txa_exp_sop(hrt_txa_exp_sop),
    .hrt_txa_exp_eop(hrt_txa_exp_eop),
    .hrt_txa_exp_data(hrt_txa_exp_data),
    .exp_done_valid(exp_done_valid),
    .lane_event_q(lane_event_q)
);
