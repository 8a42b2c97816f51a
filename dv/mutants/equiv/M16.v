module prove_M16 (
    input wire clk,
    input wire rst_n
);

  wire differs;
  wire gold_second;
  wire gate_second;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk          (clk),
      .in_rst_n        (rst_n),
      .trigger         (differs),
      .\gold.s2_second (gold_second),
      .\gate.s2_second (gate_second)
  );

  reg started = 1'b0;
  reg rst_n_q = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  // Both copies power up alike and start in reset.
  always @(*) begin
    if (!started) begin
      assume (!rst_n && !differs);
    end
  end

  // Outputs and every other register agree in every cycle, rb_addr, rb_wdata
  // and rb_be included, and s2_second in every cycle out of reset whose last
  // edge was not in reset. Reset may come back at any cycle.
  always @(*) begin
    m16_ports_state : assert (!differs);
    if (rst_n && rst_n_q) begin
      m16_second : assert (gold_second == gate_second);
    end
  end

endmodule
