module prove_pmux_whole (
    input wire         clk,
    input wire         rst_n,
    input wire [  2:0] in_valid,
    input wire [  2:0] in_sop,
    input wire [  2:0] in_eop,
    input wire [383:0] in_data,
    input wire         out_ready
);

  localparam PRODUCERS = 3;
  localparam [2:0] WITHDRAW = 3'b011;

  wire [  2:0] in_ready;
  wire         out_valid;
  wire         out_sop;
  wire         out_eop;
  wire [127:0] out_data;

  cm_txa_pmux dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_sop(in_sop),
      .in_eop(in_eop),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_sop(out_sop),
      .out_eop(out_eop),
      .out_data(out_data),
      .out_src()
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // PRODUCER HISTORY
  reg [2:0] inside_q;  // producer has sent the first beat of a TLP
  reg [2:0] in_valid_q;
  reg [2:0] in_ready_q;
  reg [2:0] in_sop_q;
  reg [2:0] in_eop_q;
  reg [383:0] in_data_q;
  reg out_valid_q;
  reg out_ready_q;
  reg out_sop_q;
  reg out_eop_q;
  reg [127:0] out_data_q;
  reg rst_n_q;
  integer p;

  always @(posedge clk) begin
    rst_n_q     <= rst_n;
    in_valid_q  <= in_valid;
    in_ready_q  <= in_ready;
    in_sop_q    <= in_sop;
    in_eop_q    <= in_eop;
    in_data_q   <= in_data;
    out_valid_q <= out_valid;
    out_ready_q <= out_ready;
    out_sop_q   <= out_sop;
    out_eop_q   <= out_eop;
    out_data_q  <= out_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 3'b000;
    end else begin
      for (p = 0; p < PRODUCERS; p = p + 1) begin
        if (in_valid[p] && in_ready[p]) begin
          inside_q[p] <= !in_eop[p];
        end
      end
    end
  end

  // PRODUCER RULES
  // Valid, once high, stays high with its data stable until the transfer,
  // and a TLP starts with sop on its first beat only. The ring engine (0)
  // and MSI-X (1) may withdraw a first beat that is not yet taken.
  always @(*) begin
    if (rst_n && rst_n_q) begin
      for (p = 0; p < PRODUCERS; p = p + 1) begin
        if (in_valid_q[p] && !in_ready_q[p]) begin
          if (in_valid[p]) begin
            assume (in_sop[p] == in_sop_q[p] && in_eop[p] == in_eop_q[p] &&
                    in_data[128*p+:128] == in_data_q[128*p+:128]);
          end else begin
            assume (WITHDRAW[p] && in_sop_q[p]);
          end
        end
      end
    end
    for (p = 0; p < PRODUCERS; p = p + 1) begin
      if (in_valid[p]) begin
        assume (in_sop[p] == !inside_q[p]);
      end
    end
  end

  // PROPERTIES
  genvar g;
  generate
    for (g = 0; g < PRODUCERS; g = g + 1) begin : g_producer
      always @(posedge clk) begin
        if (rst_n && inside_q[g]) begin
          pmux_whole : assert ((in_ready & ~(3'b001 << g)) == 3'b000);
        end
        if (rst_n && in_ready[g]) begin
          pmux_through :
          assert (in_valid[g] && out_sop == in_sop[g] && out_eop == in_eop[g] &&
                                 out_data == in_data[128*g+:128]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        pmux_one : assert (in_ready == 3'b001 || in_ready == 3'b010 || in_ready == 3'b100);
      end else begin
        pmux_none : assert (in_ready == 3'b000);
      end
      // Only a withdrawn first beat may leave the port untaken, and the port
      // then stays empty for that cycle.
      if (rst_n_q && out_valid_q && !out_ready_q) begin
        if (out_valid) begin
          pmux_hold :
          assert (out_sop == out_sop_q && out_eop == out_eop_q && out_data == out_data_q);
        end else begin
          pmux_withdraw : assert (out_sop_q);
        end
      end
    end
  end

endmodule
