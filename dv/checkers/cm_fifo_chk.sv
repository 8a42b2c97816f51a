// Assertions for every cm_fifo instance.
module cm_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input logic          clk,
    input logic          rst_n,
    input logic          push,
    input logic          pop,
    input logic          full,
    input logic          empty,
    input logic [AW:0]   count
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("cm_fifo push while full");

  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("cm_fifo pop while empty");

  a_count_range : assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("cm_fifo count out of range");

  a_flags : assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == DEPTH)) && (empty == (count == 0)))
  else $error("cm_fifo flags disagree with count");

endmodule

bind cm_fifo cm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW(AW)
) u_cm_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .full(full),
    .empty(empty),
    .count(count)
);
