module prove_M29 (
    input wire clk,
    input wire rst_n
);

  wire        differs;
  wire [32:0] gold_flr_done;
  wire [32:0] gate_flr_done;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk               (clk),
      .in_rst_n             (rst_n),
      .trigger              (differs),
      .\gold.msix_flr_done  (gold_flr_done),
      .\gate.msix_flr_done  (gate_flr_done)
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

  // Outputs and every other register agree in every cycle, and the mutated
  // register in every cycle out of reset whose last edge was not in reset.
  // Reset may come back at any cycle.
  always @(*) begin
    m29_ports_state : assert (!differs);
    if (rst_n && rst_n_q) begin
      m29_flr_done : assert (gold_flr_done == gate_flr_done);
    end
  end

endmodule
