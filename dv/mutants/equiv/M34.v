module prove_M34 (
    input wire clk,
    input wire rst_n
);

  wire differs;
  wire busy;
  wire gold_state_done;
  wire gate_state_done;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk                 (clk),
      .in_rst_n               (rst_n),
      .trigger                (differs),
      .gold_busy              (busy),
      .\gold.state_done_q     (gold_state_done),
      .\gate.state_done_q     (gate_state_done)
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

  // Outputs and every other register agree in every cycle, and state_done_q
  // whenever a load is in progress.
  always @(*) begin
    m34_ports_state : assert (!differs);
    if (busy) begin
      m34_state_done : assert (gold_state_done == gate_state_done);
    end
  end

endmodule
