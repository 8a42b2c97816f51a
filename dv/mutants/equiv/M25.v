module prove_M25 (
    input wire clk,
    input wire rst_n
);

  wire        differs;
  wire [63:0] gold_keep;
  wire [63:0] gate_keep;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk       (clk),
      .in_rst_n     (rst_n),
      .trigger      (differs),
      .\gold.keep_q (gold_keep),
      .\gate.keep_q (gate_keep)
  );

  reg started = 1'b0;
  reg rst_n_q = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  // Both copies power up alike, registers without a reset included, and
  // start in reset.
  always @(*) begin
    if (!started) begin
      assume (!rst_n && !differs);
    end
  end

  // Outputs and every other register agree in every cycle, victim_q
  // included, and keep_q in every cycle out of reset whose last edge was not
  // in reset. Reset may come back at any cycle.
  always @(*) begin
    m25_ports_state : assert (!differs);
    if (rst_n && rst_n_q) begin
      m25_keep : assert (gold_keep == gate_keep);
    end
  end

endmodule
