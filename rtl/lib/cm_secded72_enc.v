// SECDED (72,64) encoder, data in bits 63:0 and check bits above.
module cm_secded72_enc (
    input  wire [63:0] data,
    output wire [71:0] code
);

  // Data bit n sits at the n-th Hamming position that is not a power of two
  function [63:0] check_mask;
    input integer bit_index;
    integer position;
    integer n;
    begin
      check_mask = 64'd0;
      n = 0;
      for (position = 3; position < 72; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (((position >> bit_index) & 1) != 0) begin
            check_mask[n] = 1'b1;
          end
          n = n + 1;
        end
      end
    end
  endfunction

  localparam [63:0] MASK0 = check_mask(0);
  localparam [63:0] MASK1 = check_mask(1);
  localparam [63:0] MASK2 = check_mask(2);
  localparam [63:0] MASK3 = check_mask(3);
  localparam [63:0] MASK4 = check_mask(4);
  localparam [63:0] MASK5 = check_mask(5);
  localparam [63:0] MASK6 = check_mask(6);

  wire [6:0] hamming;

  assign hamming[0] = ^(data & MASK0);
  assign hamming[1] = ^(data & MASK1);
  assign hamming[2] = ^(data & MASK2);
  assign hamming[3] = ^(data & MASK3);
  assign hamming[4] = ^(data & MASK4);
  assign hamming[5] = ^(data & MASK5);
  assign hamming[6] = ^(data & MASK6);

  assign code = {^{data, hamming}, hamming, data};

endmodule
