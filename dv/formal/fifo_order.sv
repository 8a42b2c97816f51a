module prove_fifo_order #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire             mark        // follow the entry pushed in this cycle
);

  wire [WIDTH-1:0] pop_data;
  wire             full;
  wire             empty;
  wire [     AW:0] count;

  cm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .pop_data(pop_data),
      .full(full),
      .empty(empty),
      .count(count)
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

  // FOLLOWED ENTRY
  wire             do_push = push && !full;
  wire             do_pop = pop && !empty;
  reg              follow_q;
  reg  [WIDTH-1:0] follow_data_q;
  reg  [     AW:0] ahead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_q      <= 1'b0;
      follow_data_q <= {WIDTH{1'b0}};
      ahead_q       <= {(AW + 1) {1'b0}};
    end else if (!follow_q) begin
      if (mark && do_push) begin
        follow_q      <= 1'b1;
        follow_data_q <= push_data;
        ahead_q       <= count - {{AW{1'b0}}, do_pop};
      end
    end else if (do_pop) begin
      if (ahead_q == {(AW + 1) {1'b0}}) begin
        follow_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n && follow_q) begin
      fifo_kept : assert (!empty && ahead_q < count);
      if (ahead_q == {(AW + 1) {1'b0}}) begin
        fifo_order : assert (pop_data == follow_data_q);
      end
    end
  end

endmodule
