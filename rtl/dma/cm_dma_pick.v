// Round-robin pick among request bits, starting after the last bit taken.
module cm_dma_pick #(
    parameter N  = 32,
    parameter IW = 5
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [ N-1:0] req,
    input  wire          take,
    output wire          valid,
    output wire [ N-1:0] grant,
    output reg  [IW-1:0] index
);

  localparam [N-1:0] ABOVE_FIRST = {{(N - 1) {1'b1}}, 1'b0};

  // Bit i is the OR of bits i down to 0, in log2(N) levels.
  function [N-1:0] prefix_or;
    input [N-1:0] bits;
    reg [N-1:0] acc;
    integer span;
    begin
      acc = bits;
      for (span = 1; span < N; span = span * 2) begin
        acc = acc | (acc << span);
      end
      prefix_or = acc;
    end
  endfunction

  reg  [N-1:0] above_q;  // bits after the last one taken

  // LOWEST SET BIT, AFTER THE LAST PICK FIRST
  // Both candidates are found side by side so that the OR of the upper
  // requests only drives the final select.
  wire [N-1:0] req_above = req & above_q;
  wire [N-1:0] first_above = req_above & ~(prefix_or(req_above) << 1);
  wire [N-1:0] first_any = req & ~(prefix_or(req) << 1);

  assign grant = (|req_above) ? first_above : first_any;
  assign valid = |req;

  integer i;

  always @(*) begin
    index = {IW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        index = index | i[IW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= ABOVE_FIRST;
    end else if (take) begin
      above_q <= prefix_or(grant) << 1;
    end
  end

endmodule
