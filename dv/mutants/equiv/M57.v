module prove_M57 (
    input wire clk,
    input wire rst_n
);

  wire       differs;
  wire       beat_valid;
  wire [1:0] gold_status;
  wire [1:0] gate_status;

  // Every other input of the two copies is shared and left free.
  miter u_miter (
      .in_clk               (clk),
      .in_rst_n             (rst_n),
      .trigger              (differs),
      .gold_beat_valid_s1   (beat_valid),
      .\gold.beat_status_s1 (gold_status),
      .\gate.beat_status_s1 (gate_status)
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

  // Outputs and every other register agree in every cycle, and the status of
  // a registered beat whenever the beat is valid.
  always @(*) begin
    m57_ports_state : assert (!differs);
    if (beat_valid) begin
      m57_beat_status : assert (gold_status == gate_status);
    end
  end

endmodule
