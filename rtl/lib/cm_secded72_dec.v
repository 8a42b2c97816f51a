// SECDED (72,64) decoder with single-error correction and double-error detection.
module cm_secded72_dec (
    input  wire [71:0] code,
    output wire [63:0] data,
    output wire        single,  // one bit corrected
    /* verilator lint_off SYMRSVDWORD */
    output wire        double   // uncorrectable, data not valid
    /* verilator lint_on SYMRSVDWORD */
);

  function [6:0] data_position;
    input integer index;
    integer position;
    integer n;
    begin
      data_position = 7'd0;
      n = 0;
      for (position = 3; position < 72; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (n == index) begin
            data_position = position[6:0];
          end
          n = n + 1;
        end
      end
    end
  endfunction

  localparam [6:0] LAST_POSITION = 7'd71;

  wire [63:0] stored = code[63:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] recoded;  // only its Hamming check bits are compared
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 6:0] syndrome;
  wire        parity = ^code;
  wire [63:0] flip;

  // Syndrome from the check bits the stored data would have
  cm_secded72_enc u_recode (
      .data(stored),
      .code(recoded)
  );

  assign syndrome = recoded[70:64] ^ code[70:64];

  genvar i;
  generate
    for (i = 0; i < 64; i = i + 1) begin : g_flip
      localparam [6:0] POSITION = data_position(i);
      assign flip[i] = parity && (syndrome == POSITION);
    end
  endgenerate

  // A syndrome past the last position with odd parity means three or more flips
  assign data   = stored ^ flip;
  assign single = parity && (syndrome <= LAST_POSITION);
  assign double = (!parity && (syndrome != 7'd0)) || (parity && (syndrome > LAST_POSITION));

endmodule
