module prove_M37 (
    input wire clk,
    input wire rst_n
);

  wire       differs;
  wire       valid;
  wire       item;
  wire [5:0] gold_instance;
  wire [5:0] gate_instance;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk                   (clk),
      .in_rst_n                 (rst_n),
      .trigger                  (differs),
      .gold_dseq_drsp_valid     (valid),
      .\gold_u_collect.item_q   (item),
      .\gold.dseq_drsp_instance (gold_instance),
      .\gate.dseq_drsp_instance (gate_instance)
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

  // Every other output and register agrees in every cycle. The instance of a
  // response entry agrees while dseq_drsp_valid is high, and the register
  // behind it whenever it holds an item.
  always @(*) begin
    m37_ports_state : assert (!differs);
    if (valid) begin
      m37_entry_instance : assert (gold_instance == gate_instance);
    end
    if (item) begin
      m37_item_instance : assert (gold_instance == gate_instance);
    end
  end

endmodule
