// SECDED (39,32) decoder with single-error correction and double-error detection.
module cm_secded_dec (
    input  wire [38:0] code,
    output wire [31:0] data,
    output wire        single,  // one bit corrected
    output wire        double   // uncorrectable, data not valid
);

  function [5:0] data_position;
    input integer index;
    integer position;
    integer n;
    begin
      data_position = 6'd0;
      n = 0;
      for (position = 3; position < 39; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (n == index) begin
            data_position = position[5:0];
          end
          n = n + 1;
        end
      end
    end
  endfunction

  localparam [5:0] LAST_POSITION = 6'd38;

  wire [31:0] stored = code[31:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [38:0] recoded;  // only its Hamming check bits are compared
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 5:0] syndrome;
  wire        parity = ^code;
  wire [31:0] flip;

  // Syndrome from the check bits the stored data would have
  cm_secded_enc u_recode (
      .data(stored),
      .code(recoded)
  );

  assign syndrome = recoded[37:32] ^ code[37:32];

  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_flip
      localparam [5:0] POSITION = data_position(i);
      assign flip[i] = parity && (syndrome == POSITION);
    end
  endgenerate

  // A syndrome past the last position with odd parity means three or more flips
  assign data   = stored ^ flip;
  assign single = parity && (syndrome <= LAST_POSITION);
  assign double = (!parity && (syndrome != 6'd0)) || (parity && (syndrome > LAST_POSITION));

endmodule
