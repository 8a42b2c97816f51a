// 32-bit 3:2 carry-save compressor, carry vector already shifted left.
module cm_cnd_csa (
    input  wire [31:0] in_x,
    input  wire [31:0] in_y,
    input  wire [31:0] in_z,
    output wire [31:0] sum,
    output wire [31:0] carry
);

  // The carry out of bit 31 is dropped, as the sum is modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum      = in_x ^ in_y ^ in_z;
  assign majority = (in_x & in_y) | (in_x & in_z) | (in_y & in_z);
  assign carry    = {majority[30:0], 1'b0};

endmodule
