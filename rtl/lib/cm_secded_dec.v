// SECDED (39,32) decoder with single-error correction and double-error detection.
module cm_secded_dec (
    input  wire [38:0] code,
    output wire [31:0] data,
    output wire        single,  // one bit corrected
    output wire        double   // uncorrectable, data not valid
);

  function [31:0] check_mask;
    input integer bit_index;
    integer position;
    integer n;
    begin
      check_mask = 32'd0;
      n = 0;
      for (position = 3; position < 39; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (((position >> bit_index) & 1) != 0) begin
            check_mask[n] = 1'b1;
          end
          n = n + 1;
        end
      end
    end
  endfunction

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

  localparam [31:0] MASK0 = check_mask(0);
  localparam [31:0] MASK1 = check_mask(1);
  localparam [31:0] MASK2 = check_mask(2);
  localparam [31:0] MASK3 = check_mask(3);
  localparam [31:0] MASK4 = check_mask(4);
  localparam [31:0] MASK5 = check_mask(5);
  localparam [5:0] LAST_POSITION = 6'd38;

  wire [31:0] stored = code[31:0];
  wire [ 5:0] syndrome;
  wire        parity = ^code;
  wire [31:0] flip;

  assign syndrome[0] = ^(stored & MASK0) ^ code[32];
  assign syndrome[1] = ^(stored & MASK1) ^ code[33];
  assign syndrome[2] = ^(stored & MASK2) ^ code[34];
  assign syndrome[3] = ^(stored & MASK3) ^ code[35];
  assign syndrome[4] = ^(stored & MASK4) ^ code[36];
  assign syndrome[5] = ^(stored & MASK5) ^ code[37];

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
