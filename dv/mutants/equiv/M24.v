module prove_M24 (
    input wire clk,
    input wire rst_n
);

  wire differs;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(rst_n),
      .trigger (differs)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Both copies power up alike, registers without a reset included.
  always @(*) begin
    if (!started) begin
      assume (!differs);
    end
  end

  // Outputs and every register agree in every cycle.
  always @(*) begin
    m24_ports_state : assert (!differs);
  end

endmodule
