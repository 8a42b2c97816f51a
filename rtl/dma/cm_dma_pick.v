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
    output reg  [IW-1:0] index
);

  reg [IW-1:0] last_q;
  wire [N-1:0] upto_last = (({{(N - 1) {1'b0}}, 1'b1} << last_q) << 1) - 1'b1;
  wire [N-1:0] after_last = req & ~upto_last;

  integer i;

  // LOWEST SET BIT, AFTER THE LAST PICK FIRST
  always @(*) begin
    index = {IW{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (req[i]) begin
        index = i[IW-1:0];
      end
    end
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (after_last[i]) begin
        index = i[IW-1:0];
      end
    end
  end

  assign valid = |req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= {IW{1'b0}};
    end else if (take) begin
      last_q <= index;
    end
  end

endmodule
