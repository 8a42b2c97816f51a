module prove_M33 (
    input wire clk,
    input wire rst_n
);

  wire differs;
  wire busy;
  wire gold_need_state;
  wire gate_need_state;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk                 (clk),
      .in_rst_n               (rst_n),
      .trigger                (differs),
      .gold_busy              (busy),
      .\gold.need_state_q     (gold_need_state),
      .\gate.need_state_q     (gate_need_state)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Both copies power up alike, registers without a reset included, and
  // start in reset.
  always @(*) begin
    if (!started) begin
      assume (!rst_n && !differs);
    end
  end

  // Outputs and every other register agree in every cycle, and need_state_q
  // whenever a load is in progress.
  always @(*) begin
    m33_ports_state : assert (!differs);
    if (busy) begin
      m33_need_state : assert (gold_need_state == gate_need_state);
    end
  end

endmodule
