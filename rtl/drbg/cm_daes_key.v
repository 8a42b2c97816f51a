// One AES-256 key expansion step, registered with the key window.
`include "cm_drbg_widths.vh"

module cm_daes_key #(
    parameter       ROTATE = 1,     // RotWord and Rcon, on every second step
    parameter [7:0] RCON   = 8'h01
) (
    input  wire                      clk,
    input  wire [`CM_DRBG_KEY_W-1:0] window_in,  // round keys r-1 and r
    output reg  [`CM_DRBG_KEY_W-1:0] window_q    // round keys r and r+1
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KEY_W = CM_DRBG_KEY_W;
  localparam WORD = 32;

  wire [WORD-1:0] last_word;
  wire [WORD-1:0] sbox_in;
  wire [WORD-1:0] sub_word;
  wire [WORD-1:0] temp;
  wire [WORD-1:0] next0;
  wire [WORD-1:0] next1;
  wire [WORD-1:0] next2;
  wire [WORD-1:0] next3;

  assign last_word = window_in[WORD-1:0];

  generate
    if (ROTATE != 0) begin : g_rotate
      assign sbox_in = {last_word[23:0], last_word[31:24]};
    end else begin : g_plain
      assign sbox_in = last_word;
    end
  endgenerate

  // SUBWORD
  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_sbox
      cm_daes_sbox u_sbox (
          .in_byte (sbox_in[8*i+:8]),
          .out_byte(sub_word[8*i+:8])
      );
    end
  endgenerate

  // NEXT FOUR WORDS
  assign temp  = sub_word ^ ((ROTATE != 0) ? {RCON, 24'h000000} : {WORD{1'b0}});
  assign next0 = window_in[KEY_W-1-:WORD] ^ temp;
  assign next1 = window_in[KEY_W-1-WORD-:WORD] ^ next0;
  assign next2 = window_in[KEY_W-1-2*WORD-:WORD] ^ next1;
  assign next3 = window_in[KEY_W-1-3*WORD-:WORD] ^ next2;

  always @(posedge clk) begin
    window_q <= {window_in[KEY_W/2-1:0], next0, next1, next2, next3};
  end

endmodule
