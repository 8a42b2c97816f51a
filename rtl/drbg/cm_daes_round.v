// One AES round stage, registered at its output.
`include "cm_drbg_widths.vh"

module cm_daes_round #(
    parameter MIX = 1  // MixColumns, off in the last round
) (
    input  wire                        clk,
    input  wire [`CM_DRBG_BLOCK_W-1:0] state_in,
    input  wire [`CM_DRBG_BLOCK_W-1:0] round_key,
    output reg  [`CM_DRBG_BLOCK_W-1:0] state_q
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLOCK_W = CM_DRBG_BLOCK_W;
  localparam BYTES = BLOCK_W / 8;

  function [7:0] xtime;
    input [7:0] value;
    xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Byte i of the state sits in bits 127-8i down to 120-8i, and byte r + 4c
  // is row r of column c.
  wire [BLOCK_W-1:0] sub_bytes;
  wire [BLOCK_W-1:0] shift_rows;
  wire [BLOCK_W-1:0] mix_columns;

  genvar i;
  genvar col;

  // SUBBYTES
  generate
    for (i = 0; i < BYTES; i = i + 1) begin : g_sbox
      cm_daes_sbox u_sbox (
          .in_byte (state_in[BLOCK_W-1-8*i-:8]),
          .out_byte(sub_bytes[BLOCK_W-1-8*i-:8])
      );
    end
  endgenerate

  // SHIFTROWS
  // Row r of column c takes row r of column c + r.
  generate
    for (i = 0; i < BYTES; i = i + 1) begin : g_shift
      assign shift_rows[BLOCK_W-1-8*i-:8] = sub_bytes[BLOCK_W-1-8*((i+4*(i%4))%BYTES)-:8];
    end
  endgenerate

  // MIXCOLUMNS
  generate
    if (MIX != 0) begin : g_mix
      for (col = 0; col < 4; col = col + 1) begin : g_col
        wire [7:0] b0 = shift_rows[BLOCK_W-1-32*col-:8];
        wire [7:0] b1 = shift_rows[BLOCK_W-9-32*col-:8];
        wire [7:0] b2 = shift_rows[BLOCK_W-17-32*col-:8];
        wire [7:0] b3 = shift_rows[BLOCK_W-25-32*col-:8];

        assign mix_columns[BLOCK_W-1-32*col-:32] = {
          xtime(b0) ^ xtime(b1) ^ b1 ^ b2 ^ b3,
          b0 ^ xtime(b1) ^ xtime(b2) ^ b2 ^ b3,
          b0 ^ b1 ^ xtime(b2) ^ xtime(b3) ^ b3,
          xtime(b0) ^ b0 ^ b1 ^ b2 ^ xtime(b3)
        };
      end
    end else begin : g_last
      assign mix_columns = shift_rows;
    end
  endgenerate

  // ADDROUNDKEY
  always @(posedge clk) begin
    state_q <= mix_columns ^ round_key;
  end

endmodule
