// Top of the miter of a mutant whose register is read only while a condition
// of the design holds. The copies with and without the mutant share every
// input, left free, and start in reset with every register alike, registers
// without a reset included; reset may come back in any later cycle. The
// miter script names the two copies of the mutated register mutated_gold and
// mutated_gate, W bits each, and the condition, taken from the copy without
// the mutant, guard.
module prove_guarded #(
    parameter W = 1
) (
    input wire clk,
    input wire rst_n
);

  wire         differs;
  wire [W-1:0] mutated_gold;
  wire [W-1:0] mutated_gate;
  wire         guard;

  miter u_miter (
      .in_clk      (clk),
      .in_rst_n    (rst_n),
      .trigger     (differs),
      .mutated_gold(mutated_gold),
      .mutated_gate(mutated_gate),
      .guard       (guard)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Both copies power up alike and start in reset.
  always @(*) begin
    if (!started) begin
      assume (!rst_n && !differs);
    end
  end

  // Outputs and every other register agree in every cycle, and the mutated
  // register whenever the guard is high.
  always @(*) begin
    ports_state : assert (!differs);
    if (guard) begin
      mutated : assert (mutated_gold == mutated_gate);
    end
  end

endmodule
