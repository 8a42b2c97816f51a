module cm_atc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 32:0] ats_en,
    input logic         rx_valid,
    input logic         rx_ready,
    input logic         rx_sop,
    input logic [127:0] rx_data,
    input logic [  5:0] rx_func,
    input logic         lk_valid,
    input logic         lk_ready,
    input logic [  1:0] lk_kind,
    input logic [  5:0] lk_func,
    input logic         an_valid,
    input logic         an_hit,
    input logic [  7:0] an_seq,
    input logic [ 32:0] fill,
    input logic         stop_valid,
    input logic [  2:0] stop_cause,
    input logic [  7:0] oldest,
    input logic         req_valid,
    input logic         req_ready,
    input logic         req_sop,
    input logic         req_eop,
    input logic [127:0] req_data,
    input logic         inv_valid,
    input logic         inv_ready,
    input logic         inv_sop,
    input logic         inv_eop,
    input logic [127:0] inv_data,
    input logic         err_valid,
    input logic [  5:0] err_func,
    input logic [127:0] err_hdr,
    input logic         inst_keep,
    input logic         clr_valid,
    input logic [  7:0] seq_next,
    input logic [  7:0] drain_record,
    input logic [ 63:0] lookup_match,
    input logic         lookup_take
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RX_STALL_MAX = CM_ATC_SLOTS + 2;
  localparam logic [1:0] KIND_FINAL = 2'd1;

  // LOOKUP ANSWERS
  a_answer_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid && lk_ready |-> ##2 an_valid)
  else $error("cm_atc: accepted lookup not answered two cycles later");

  a_answer_only_after_two :
  assert property (@(posedge clk) disable iff (!rst_n) an_valid |-> $past(
      lk_valid && lk_ready, 2
  ))
  else $error("cm_atc: answer without a lookup two cycles earlier");

  a_miss_without_ats :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && lk_ready && !ats_en[lk_func] |-> ##2 !an_hit)
  else $error("cm_atc: hit for a function whose ATS enable was low");

  a_single_entry :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> $onehot0(lookup_match))
  else $error("cm_atc: one function and page held in two entries");

  // WRITE NUMBERS
  logic [7:0] seq_expect_q;
  logic [1:0] kind_q1;
  logic [1:0] kind_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_expect_q <= 8'd0;
      kind_q1      <= 2'd0;
      kind_q2      <= 2'd0;
    end else begin
      kind_q1 <= lk_kind;
      kind_q2 <= kind_q1;
      if (an_valid && an_hit && kind_q2 == KIND_FINAL) begin
        seq_expect_q <= seq_expect_q + 8'd1;
      end
    end
  end

  a_seq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      an_valid && an_hit && kind_q2 == KIND_FINAL |-> an_seq == seq_expect_q)
  else $error("cm_atc: write number %0d, expected %0d", an_seq, seq_expect_q);

  // RX STALLS
  int stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 0;
    end else begin
      stall_q <= (rx_valid && !rx_ready) ? stall_q + 1 : 0;
    end
  end

  a_rx_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q <= RX_STALL_MAX)
  else $error("cm_atc: RX held for %0d cycles", stall_q);

  // Installs are at least two cycles apart, which the replacement choice needs.
  a_install_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) inst_keep |=> !inst_keep)
  else $error("cm_atc: installs in consecutive cycles");

  // TRANSLATION REQUESTS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_data
  ))
  else $error("cm_atc: translation request changed or withdrawn before ready");

  a_req_format :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_sop && req_eop
      && req_data[CM_TD_TAG_LO+8+:2] == 2'd0 && req_data[CM_TD_LEN_LO+:10] == 10'd2
      && req_data[CM_TD_ADDR_LO+:12] == 12'd0 && req_data[CM_TD_FUNC_LO+:6] < CM_NFUNC)
  else $error("cm_atc: malformed translation request descriptor");

  // INVALIDATE COMPLETIONS
  a_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && !inv_ready |=> inv_valid && $stable(
      inv_data
  ))
  else $error("cm_atc: invalidate completion changed or withdrawn before ready");

  a_inv_format :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid |-> inv_sop && inv_eop
      && inv_data[CM_PD_KIND] && inv_data[CM_PD_CC_LO+:3] == 3'd1
      && $onehot(inv_data[CM_PD_ITAG_LO+:32]))
  else $error("cm_atc: malformed invalidate completion descriptor");

  // Clears run at arrival while an older invalidation may still drain, so
  // the number that must have retired is the one the engine keeps for the
  // invalidation it is completing. Each record is the next number to give in
  // the cycle after some clear, so it can never be older than the newest
  // such number.
  logic [7:0] newest_q;
  logic       clr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= 8'd0;
      clr_q    <= 1'b0;
    end else begin
      clr_q <= clr_valid;
      if (clr_q) begin
        newest_q <= seq_next;
      end
    end
  end

  logic [7:0] drain_gap;
  logic [7:0] record_age;
  assign drain_gap  = oldest - drain_record;
  assign record_age = newest_q - drain_record;

  a_record_age :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(inv_valid) |-> $past(!record_age[7]))
  else $error("cm_atc: drain record newer than any recorded number");

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(inv_valid) |-> $past(!drain_gap[7]))
  else $error("cm_atc: invalidate completion before the drain");

  // RING STOP AND ERRORS
  a_stop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) stop_valid |-> stop_cause >= 3'd4)
  else $error("cm_atc: stop cause %0d", stop_cause);

  a_fill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill))
  else $error("cm_atc: fill pulse for two functions");

  // An unexpected completion is reported with its own rx_func, which may name
  // a function that does not exist. Records come in hand-over order, so each
  // is matched by header against the completions handed over after the one
  // matched before.
  localparam int CPL_KEPT = 8;

  typedef struct {
    logic [127:0] hdr;
    logic [5:0]   func;
  } cpl_seen_t;

  cpl_seen_t  cpl_seen[$];
  logic       err_bad_q;
  logic       err_found_q;
  logic [5:0] err_func_q;
  logic [5:0] cpl_func_q;

  wire rx_is_inv = rx_data[CM_H_FMT_HI:CM_H_FMT_LO] == CM_FMT_4DW_D &&
                   rx_data[CM_H_TYPE_HI:CM_H_TYPE_LO] == CM_TYPE_MSG_ID;

  always_ff @(posedge clk or negedge rst_n) begin
    int   k;
    logic bad;
    if (!rst_n) begin
      cpl_seen.delete();
      err_bad_q   <= 1'b0;
      err_found_q <= 1'b0;
      err_func_q  <= '0;
      cpl_func_q  <= '0;
    end else begin
      k   = -1;
      bad = 1'b0;
      if (err_valid) begin
        foreach (cpl_seen[i]) if (k < 0 && cpl_seen[i].hdr == err_hdr) k = i;
        bad = k < 0 || cpl_seen[k].func != err_func;
        cpl_func_q <= k >= 0 ? cpl_seen[k].func : '0;
        for (int i = 0; i <= k; i++) void'(cpl_seen.pop_front());
      end
      err_bad_q   <= bad;
      err_found_q <= k >= 0;
      err_func_q  <= err_func;
      if (rx_valid && rx_ready && rx_sop && !rx_is_inv) begin
        cpl_seen.push_back('{rx_data, rx_func});
        if (cpl_seen.size() > CPL_KEPT) void'(cpl_seen.pop_front());
      end
    end
  end

  a_err_func :
  assert property (@(posedge clk) disable iff (!rst_n) !err_bad_q)
  else begin
    if ($sampled(err_found_q))
      $error("cm_atc: error record of function %0d for a completion of function %0d", $sampled(
             err_func_q), $sampled(cpl_func_q));
    else $error("cm_atc: error record of function %0d matches no completion handed over",
                $sampled(err_func_q));
  end

  // RESET
  // Outputs are checked from the second edge in reset, once the flops have
  // been cleared. The flag starts clear, because flops that start from a
  // random state see no reset edge when the reset net starts low.
  logic in_reset_q;
  initial in_reset_q = 1'b0;

  always @(posedge clk) begin
    in_reset_q <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n && in_reset_q) begin
      a_reset_quiet :
      assert (!an_valid && !req_valid && !inv_valid && !stop_valid && !err_valid && fill == '0)
      else $error("cm_atc: output offered in reset");
    end
  end

endmodule

bind cm_atc cm_atc_chk u_cm_atc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ats_en(ats_en),
    .rx_valid(rxd_atc_valid),
    .rx_ready(atc_rxd_ready),
    .rx_sop(rxd_atc_sop),
    .rx_data(rxd_atc_data),
    .rx_func(rxd_atc_func),
    .lk_valid(dma_atc_lk_valid),
    .lk_ready(atc_dma_lk_ready),
    .lk_kind(dma_atc_lk_kind),
    .lk_func(dma_atc_lk_func),
    .an_valid(atc_dma_an_valid),
    .an_hit(atc_dma_an_hit),
    .an_seq(atc_dma_an_seq),
    .fill(atc_dma_fill),
    .stop_valid(atc_dma_stop_valid),
    .stop_cause(atc_dma_stop_cause),
    .oldest(dma_atc_oldest),
    .req_valid(atc_txa_req_valid),
    .req_ready(txa_atc_req_ready),
    .req_sop(atc_txa_req_sop),
    .req_eop(atc_txa_req_eop),
    .req_data(atc_txa_req_data),
    .inv_valid(atc_txa_inv_valid),
    .inv_ready(txa_atc_inv_ready),
    .inv_sop(atc_txa_inv_sop),
    .inv_eop(atc_txa_inv_eop),
    .inv_data(atc_txa_inv_data),
    .err_valid(atc_ctl_err_valid),
    .err_func(atc_ctl_err_func),
    .err_hdr(atc_ctl_err_hdr),
    .inst_keep(inst_keep),
    .clr_valid(clr_valid),
    .seq_next(seq_next),
    .drain_record(u_inval.record_q),
    .lookup_match(u_look.match),
    .lookup_take(u_look.lk_take)
);

// The RX hold and the lookup room are flops loaded from next-state terms, so
// each must equal the decode of the present state it stands for.
module cm_atc_slots_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rx_hold,
    input logic       lk_room,
    input logic [7:0] due_wait,
    input logic [3:0] held_valid
);

  a_hold_decode :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hold == (|due_wait))
  else $error("cm_atc_slots: RX hold %0b, slots due and waiting %b", rx_hold, due_wait);

  a_room_decode :
  assert property (@(posedge clk) disable iff (!rst_n) lk_room == ($countones(held_valid) <= 2))
  else $error("cm_atc_slots: lookup room %0b with held misses %b", lk_room, held_valid);

endmodule

bind cm_atc_slots cm_atc_slots_chk u_cm_atc_slots_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_hold(rx_hold),
    .lk_room(lk_room),
    .due_wait(due_wait),
    .held_valid(held_valid_q)
);
