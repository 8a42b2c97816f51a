// Consumed credit counts of one flow-control type checked against its limits.
`include "cm_widths.vh"

module cm_txa_cred #(
    parameter CANDIDATES = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [       `CM_CRED_HDR_W-1:0] hdr_limit,
    input  wire [      `CM_CRED_DATA_W-1:0] data_limit,
    input  wire                             hdr_inf,
    input  wire                             data_inf,
    input  wire [CANDIDATES*`CM_NEED_W-1:0] need,        // data credits of each head TLP
    output wire [           CANDIDATES-1:0] ok,
    input  wire                             take,        // one TLP of this type granted
    input  wire [           `CM_NEED_W-1:0] take_need,
    input  wire                             give,        // a granted TLP withdrawn unsent
    input  wire [           `CM_NEED_W-1:0] give_need
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include file holds more fields than one module uses.
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HDR_W = CM_CRED_HDR_W;
  localparam DATA_W = CM_CRED_DATA_W;

  // LIMITS AND CONSUMED COUNTS
  // Limits are registered once; a late limit only delays a start, because
  // limits never move back. A TLP withdrawn after its grant gives its
  // credits back, because the controller never sees it.
  reg [ HDR_W-1:0] hdr_limit_q;
  reg [DATA_W-1:0] data_limit_q;
  reg              hdr_inf_q;
  reg              data_inf_q;
  reg [ HDR_W-1:0] hdr_used_q;
  reg [DATA_W-1:0] data_used_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_limit_q  <= {HDR_W{1'b0}};
      data_limit_q <= {DATA_W{1'b0}};
      hdr_inf_q    <= 1'b0;
      data_inf_q   <= 1'b0;
      hdr_used_q   <= {HDR_W{1'b0}};
      data_used_q  <= {DATA_W{1'b0}};
    end else begin
      hdr_limit_q <= hdr_limit;
      data_limit_q <= data_limit;
      hdr_inf_q <= hdr_inf;
      data_inf_q <= data_inf;
      hdr_used_q <= hdr_used_q + {{(HDR_W - 1) {1'b0}}, take} - {{(HDR_W - 1) {1'b0}}, give};
      data_used_q <= data_used_q + (take ? {3'd0, take_need} : {DATA_W{1'b0}}) -
          (give ? {3'd0, give_need} : {DATA_W{1'b0}});
    end
  end

  // CHECKS
  // (limit - (used + need)) mod 2^n must not exceed 2^(n-1).
  wire [HDR_W-1:0] hdr_left = hdr_limit_q - hdr_used_q - 1'b1;
  wire hdr_ok = hdr_inf_q || !hdr_left[HDR_W-1] || (hdr_left == {1'b1, {(HDR_W - 1) {1'b0}}});

  genvar c;
  generate
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_cand
      wire [DATA_W-1:0] data_left = data_limit_q - data_used_q - {{(DATA_W - CM_NEED_W) {1'b0}}, need[c*CM_NEED_W+:CM_NEED_W]};
      wire              data_ok = data_inf_q || !data_left[DATA_W-1] ||
                                  (data_left == {1'b1, {(DATA_W - 1) {1'b0}}});

      assign ok[c] = hdr_ok && data_ok;
    end
  endgenerate

endmodule
