module prove_M29 (
    input wire clk,
    input wire rst_n
);

  wire ports_differ;
  wire state_differs;
  wire flr_differs;

  // Every other input of the two copies is shared and left free.
  miter_ports u_ports (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .trigger(ports_differ)
  );

  miter_state u_state (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .trigger(state_differs)
  );

  miter_flr u_flr (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .trigger(flr_differs)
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
      assume (!rst_n && !state_differs);
    end
  end

  // Outputs and every other register agree in every cycle, and the mutated
  // register from the second cycle out of reset on.
  always @(posedge clk) begin
    if (started) begin
      m29_ports : assert (!ports_differ);
      m29_state : assert (!state_differs);
    end
    if (rst_n && rst_n_q) begin
      m29_flr_done : assert (!flr_differs);
    end
  end

endmodule
