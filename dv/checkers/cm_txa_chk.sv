module cm_txa_chk #(
    parameter MAX_BEATS = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tx_valid,
    input logic         tx_ready,
    input logic         tx_sop,
    input logic         tx_eop,
    input logic [127:0] tx_data,
    input logic [  3:0] in_valid,
    input logic [  3:0] in_ready,
    input logic [  3:0] in_sop,
    input logic [  3:0] in_eop,
    input logic [511:0] in_data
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
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!tx_valid && in_ready == 4'd0)
      else $error("cm_txa: transfer offered or taken in reset");
    end
  end

  // PRODUCER PORTS
  genvar p;
  generate
    for (p = 0; p < 4; p++) begin : g_in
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

      a_in_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[p] && !in_ready[p] |=> in_valid[p] && $stable(
          in_sop[p]
      ) && $stable(
          in_eop[p]
      ) && $stable(
          in_data[128*p+:128]
      ))
      else $error("cm_txa: producer %0d withdrew or changed a beat", p);

      a_in_sop :
      assert property (@(posedge clk) disable iff (!rst_n) in_valid[p] |-> (in_sop[p] == !inside_q))
      else $error("cm_txa: producer %0d sop out of place", p);

      a_in_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[p] && inside_q |-> beats_q < MAX_BEATS)
      else $error("cm_txa: producer %0d TLP longer than %0d beats", p, MAX_BEATS);
    end
  endgenerate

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
    .in_data(in_data)
);
