module prove_M58 (
    input wire clk,
    input wire rst_n
);

  wire         differs;
  wire         beat_valid;
  wire [127:0] gold_data;
  wire [127:0] gate_data;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk               (clk),
      .in_rst_n             (rst_n),
      .trigger              (differs),
      .gold_beat_valid_s1   (beat_valid),
      .\gold.beat_data_s1   (gold_data),
      .\gate.beat_data_s1   (gate_data)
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

  // Outputs and every other register agree in every cycle, and the data of
  // a registered beat whenever the beat is valid.
  always @(*) begin
    m58_ports_state : assert (!differs);
    if (beat_valid) begin
      m58_beat_data : assert (gold_data == gate_data);
    end
  end

endmodule
