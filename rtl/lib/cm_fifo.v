// Synchronous FIFO in flops with registered full, empty and fill count.
module cm_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter AW    = 2     // log2(DEPTH), DEPTH a power of two
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             full,
    output wire             empty,
    output wire [     AW:0] count
);

  reg  [WIDTH-1:0] mem_q                   [0:DEPTH-1];
  reg  [   AW-1:0] wr_ptr_q;
  reg  [   AW-1:0] rd_ptr_q;
  reg  [     AW:0] count_q;

  wire             do_push = push && !full;
  wire             do_pop = pop && !empty;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      count_q  <= {(AW + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  // Data flops carry no reset; nothing reads an entry before it is written.
  always @(posedge clk) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = mem_q[rd_ptr_q];
  assign full     = (count_q == DEPTH);
  assign empty    = (count_q == {(AW + 1) {1'b0}});
  assign count    = count_q;

endmodule
