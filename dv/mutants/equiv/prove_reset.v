// Top of the miter of a mutant that changes a reset value. The copies with
// and without the mutant share every input, left free, and start in reset
// with every register alike, registers without a reset included; reset may
// come back in any later cycle. The miter script names the two copies of the
// mutated register mutated_gold and mutated_gate, W bits each.
module prove_reset #(
    parameter W = 1
) (
    input wire clk,
    input wire rst_n
);

  wire         differs;
  wire [W-1:0] mutated_gold;
  wire [W-1:0] mutated_gate;

  miter u_miter (
      .in_clk      (clk),
      .in_rst_n    (rst_n),
      .trigger     (differs),
      .mutated_gold(mutated_gold),
      .mutated_gate(mutated_gate)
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

  // Outputs and every other register agree in every cycle, and the mutated
  // register in every cycle out of reset whose last edge was not in reset.
  always @(*) begin
    ports_state : assert (!differs);
    if (rst_n && rst_n_q) begin
      mutated : assert (mutated_gold == mutated_gate);
    end
  end

endmodule
