module prove_M48 (
    input wire clk,
    input wire rst_n
);

  wire         gold_valid;
  wire         gate_valid;
  wire [127:0] gold_block;
  wire [127:0] gate_block;
  wire [153:0] gold_meta;
  wire [153:0] gate_meta;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk              (clk),
      .in_rst_n            (rst_n),
      .gold_daes_dseq_valid(gold_valid),
      .gate_daes_dseq_valid(gate_valid),
      .gold_daes_dseq_block(gold_block),
      .gate_daes_dseq_block(gate_block),
      .gold_daes_dseq_meta (gold_meta),
      .gate_daes_dseq_meta (gate_meta)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Both copies start in reset, with no other register alike.
  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Valid agrees in every cycle, the block and meta word while valid is high.
  always @(*) begin
    m48_valid : assert (gold_valid == gate_valid);
    if (gold_valid) begin
      m48_block : assert (gold_block == gate_block);
      m48_meta : assert (gold_meta == gate_meta);
    end
  end

endmodule
