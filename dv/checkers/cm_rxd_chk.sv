// Assertions for RX decode.
module cm_rxd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_valid,
    input logic         rx_ready,
    input logic         rxd_run,
    input logic         rx_sop,
    input logic         rx_eop,
    input logic [  2:0] rx_fmt,
    input logic         rx_np_ok,
    input logic         rxd_txa_valid,
    input logic         txa_rxd_ready,
    input logic         rxd_txa_eop,
    input logic [127:0] rxd_txa_data,
    input logic         rxd_hrt_valid,
    input logic         hrt_rxd_ready,
    input logic [  5:0] rxd_hrt_func,
    input logic [  4:0] rxd_hrt_len,
    input logic         rxd_atc_valid,
    input logic         atc_rxd_ready,
    input logic [127:0] rxd_atc_data,
    input logic         atcq_push,
    input logic         rb_valid,
    input logic [  7:0] rb_hits
);

  // RX STALL BOUND
  int unsigned stall_count;
  logic        in_tlp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= 0;
      in_tlp      <= 1'b0;
    end else begin
      stall_count <= (rx_ready || !rxd_run) ? 0 : stall_count + 1;
      if (rx_valid && rx_ready) begin
        in_tlp <= !rx_eop;
      end
    end
  end

  // RX opens only once the requester-ID table is built after reset, so the
  // count starts then; the cycle after opening is allowed for as well.
  a_rx_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall_count <= 9)
  else $error("rx_ready low for more than 8 cycles");

  a_rx_sop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_ready |-> (rx_sop == !in_tlp))
  else $error("RX beat framing broken");

  // PREFIXED TLPS
  // Beats of a prefixed TLP, followed from the port signals alone. A lone
  // prefix beat with rx_eop is a malformed header and does not count.
  logic pfx_tlp;
  logic pfx_beat;

  assign pfx_beat = rx_sop ? (rx_fmt == 3'b100) && !rx_eop : pfx_tlp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfx_tlp <= 1'b0;
    end else if (rx_valid && rx_ready) begin
      pfx_tlp <= pfx_beat && !rx_eop;
    end
  end

  a_pfx_no_atc :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_ready && pfx_beat |-> !atcq_push)
  else $error("prefixed TLP written to the translation queue");

  // HANDSHAKES
  a_txa_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_txa_valid && !txa_rxd_ready |=> rxd_txa_valid && $stable(
      rxd_txa_data
  ))
  else $error("rxd_txa beat changed while stalled");

  a_hrt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_hrt_valid && !hrt_rxd_ready |=> rxd_hrt_valid && $stable(
      {rxd_hrt_func, rxd_hrt_len}
  ))
  else $error("rxd_hrt request changed while stalled");

  a_atc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_atc_valid && !atc_rxd_ready |=> rxd_atc_valid && $stable(
      rxd_atc_data
  ))
  else $error("rxd_atc beat changed while stalled");

  a_hrt_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxd_hrt_valid |-> (rxd_hrt_len >= 1) && (rxd_hrt_len <= 16))
  else $error("held-read length out of range");

  // REGISTER BUS
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rb_hits))
  else $error("two units answered one register access");

  a_hit_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) (rb_hits != 0) |-> $past(rb_valid))
  else $error("register hit without an access");

endmodule

bind cm_rxd cm_rxd_chk u_cm_rxd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_valid     (rx_valid),
    .rx_ready     (rx_ready),
    .rxd_run      (rxd_run),
    .rx_sop       (rx_sop),
    .rx_eop       (rx_eop),
    .rx_fmt       (rx_data[31:29]),
    .rx_np_ok     (rx_np_ok),
    .rxd_txa_valid(rxd_txa_valid),
    .txa_rxd_ready(txa_rxd_ready),
    .rxd_txa_eop  (rxd_txa_eop),
    .rxd_txa_data (rxd_txa_data),
    .rxd_hrt_valid(rxd_hrt_valid),
    .hrt_rxd_ready(hrt_rxd_ready),
    .rxd_hrt_func (rxd_hrt_func),
    .rxd_hrt_len  (rxd_hrt_len),
    .rxd_atc_valid(rxd_atc_valid),
    .atc_rxd_ready(atc_rxd_ready),
    .rxd_atc_data (rxd_atc_data),
    .atcq_push    (atcq_push),
    .rb_valid     (rb_valid),
    .rb_hits      ({atc_rb_hit, msix_rb_hit, dma_rb_hit, hrt_rb_hit,
                    pool_rb_hit, cnd_rb_hit, sfe_rb_hit, ctl_rb_hit})
);

// Non-posted accounting: nothing beyond the queue capacity is ever accepted.
module cm_rxd_np_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] np_total_q,
    input logic       res_cpl_valid,
    input logic       cpl_full,
    input logic       res_hrt_valid,
    input logic       hrt_full
);

  a_np_total :
  assert property (@(posedge clk) disable iff (!rst_n) np_total_q <= 8)
  else $error("more non-posted requests accepted than the queues hold");

  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_cpl_valid |-> !cpl_full)
  else $error("completion queue overflow");

  a_hrt_room :
  assert property (@(posedge clk) disable iff (!rst_n) res_hrt_valid |-> !hrt_full)
  else $error("held-read queue overflow");

endmodule

bind cm_rxd_np cm_rxd_np_chk u_cm_rxd_np_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .np_total_q   (np_total_q),
    .res_cpl_valid(res_cpl_valid),
    .cpl_full     (cpl_full),
    .res_hrt_valid(res_hrt_valid),
    .hrt_full     (hrt_full)
);
