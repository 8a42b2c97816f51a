// Two-stage SHA-256 round datapath shared by the two contexts.
`include "cm_widths.vh"

module cm_cnd_round (
    input  wire                    clk,
    input  wire                    load_hc,    // stage-2 context restarts from its chaining value
    input  wire [`CM_DIGEST_W-1:0] hc_s2,      // chaining value of the stage-2 context
    input  wire                    prep_load,  // stage-2 context starts a block, next pass prepares
    input  wire [            31:0] init_h,     // word h of the new chaining value
    input  wire [             5:0] k_index,    // K for the next pass of the stage-2 context
    input  wire [            31:0] word0_q,    // window word 0 (W[t])
    input  wire [            31:0] word1_q,    // window word 1 (W[t+1])
    output wire [`CM_DIGEST_W-1:0] state_q
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_sha256.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD = 32;
  localparam HALF = 16;

  // WORKING VARIABLES (STAGE-1 INPUT)
  reg  [WORD-1:0] a_q;
  reg  [WORD-1:0] b_q;
  reg  [WORD-1:0] c_q;
  reg  [WORD-1:0] d_q;
  reg  [WORD-1:0] e_q;
  reg  [WORD-1:0] f_q;
  reg  [WORD-1:0] g_q;
  reg  [WORD-1:0] h_q;
  reg  [WORD-1:0] hkw_q;  // h + K + W of the coming round
  reg  [WORD-1:0] k_q;
  reg             prep_q;

  // STAGE 1
  wire [WORD-1:0] big_sigma1;
  wire [WORD-1:0] choose;
  wire [WORD-1:0] big_sigma0;
  wire [WORD-1:0] majority;

  assign big_sigma1 = {e_q[5:0], e_q[31:6]} ^ {e_q[10:0], e_q[31:11]} ^ {e_q[24:0], e_q[31:25]};
  assign choose     = (e_q & f_q) ^ (~e_q & g_q);
  assign big_sigma0 = {a_q[1:0], a_q[31:2]} ^ {a_q[12:0], a_q[31:13]} ^ {a_q[21:0], a_q[31:22]};
  assign majority   = (a_q & b_q) ^ (a_q & c_q) ^ (b_q & c_q);

  // T1 = hkw + big_sigma1 + choose, shared by both new words
  wire [WORD-1:0] t1_sum;
  wire [WORD-1:0] t1_carry;

  cm_cnd_csa u_csa_t1 (
      .in_x (hkw_q),
      .in_y (big_sigma1),
      .in_z (choose),
      .sum  (t1_sum),
      .carry(t1_carry)
  );

  // new e = d + T1
  wire [WORD-1:0] e_sum;
  wire [WORD-1:0] e_carry;

  cm_cnd_csa u_csa_e (
      .in_x (t1_sum),
      .in_y (t1_carry),
      .in_z (d_q),
      .sum  (e_sum),
      .carry(e_carry)
  );

  // new a = T1 + big_sigma0 + majority
  wire [WORD-1:0] a_part_sum;
  wire [WORD-1:0] a_part_carry;
  wire [WORD-1:0] a_sum;
  wire [WORD-1:0] a_carry;

  cm_cnd_csa u_csa_a0 (
      .in_x (t1_sum),
      .in_y (t1_carry),
      .in_z (big_sigma0),
      .sum  (a_part_sum),
      .carry(a_part_carry)
  );

  cm_cnd_csa u_csa_a1 (
      .in_x (a_part_sum),
      .in_y (a_part_carry),
      .in_z (majority),
      .sum  (a_sum),
      .carry(a_carry)
  );

  // h + K + W one round ahead
  // The preparation pass has no round of its own and computes h + K[0] + W[0] for round 0.
  wire [WORD-1:0] hkw_h;
  wire [WORD-1:0] hkw_w;
  wire [WORD-1:0] hkw_sum;
  wire [WORD-1:0] hkw_carry;

  assign hkw_h = prep_q ? h_q : g_q;
  assign hkw_w = prep_q ? word0_q : word1_q;

  cm_cnd_csa u_csa_hkw (
      .in_x (hkw_h),
      .in_y (k_q),
      .in_z (hkw_w),
      .sum  (hkw_sum),
      .carry(hkw_carry)
  );

  // Low halves
  wire [HALF:0] a_low;
  wire [HALF:0] e_low;
  wire [HALF:0] hkw_low;

  assign a_low   = {1'b0, a_sum[HALF-1:0]} + {1'b0, a_carry[HALF-1:0]};
  assign e_low   = {1'b0, e_sum[HALF-1:0]} + {1'b0, e_carry[HALF-1:0]};
  assign hkw_low = {1'b0, hkw_sum[HALF-1:0]} + {1'b0, hkw_carry[HALF-1:0]};

  // STAGE-1 REGISTERS
  reg [HALF-1:0] a_hi_sum_s1;
  reg [HALF-1:0] a_hi_carry_s1;
  reg [  HALF:0] a_low_s1;  // carry out in the top bit
  reg [HALF-1:0] e_hi_sum_s1;
  reg [HALF-1:0] e_hi_carry_s1;
  reg [  HALF:0] e_low_s1;
  reg [HALF-1:0] hkw_hi_sum_s1;
  reg [HALF-1:0] hkw_hi_carry_s1;
  reg [  HALF:0] hkw_low_s1;
  reg [WORD-1:0] b_s1;
  reg [WORD-1:0] c_s1;
  reg [WORD-1:0] d_s1;
  reg [WORD-1:0] f_s1;
  reg [WORD-1:0] g_s1;
  reg [WORD-1:0] h_s1;

  always @(posedge clk) begin
    a_hi_sum_s1     <= a_sum[WORD-1:HALF];
    a_hi_carry_s1   <= a_carry[WORD-1:HALF];
    a_low_s1        <= a_low;
    e_hi_sum_s1     <= e_sum[WORD-1:HALF];
    e_hi_carry_s1   <= e_carry[WORD-1:HALF];
    e_low_s1        <= e_low;
    hkw_hi_sum_s1   <= hkw_sum[WORD-1:HALF];
    hkw_hi_carry_s1 <= hkw_carry[WORD-1:HALF];
    hkw_low_s1      <= hkw_low;
    b_s1            <= a_q;
    c_s1            <= b_q;
    d_s1            <= c_q;
    f_s1            <= e_q;
    g_s1            <= f_q;
    h_s1            <= g_q;
  end

  // STAGE 2
  wire [HALF-1:0] a_high;
  wire [HALF-1:0] e_high;
  wire [HALF-1:0] hkw_high;

  assign a_high   = a_hi_sum_s1 + a_hi_carry_s1 + {{(HALF - 1) {1'b0}}, a_low_s1[HALF]};
  assign e_high   = e_hi_sum_s1 + e_hi_carry_s1 + {{(HALF - 1) {1'b0}}, e_low_s1[HALF]};
  assign hkw_high = hkw_hi_sum_s1 + hkw_hi_carry_s1 + {{(HALF - 1) {1'b0}}, hkw_low_s1[HALF]};

  always @(posedge clk) begin
    if (load_hc) begin
      {a_q, b_q, c_q, d_q, e_q, f_q, g_q, h_q} <= hc_s2;
    end else begin
      a_q <= {a_high, a_low_s1[HALF-1:0]};
      b_q <= b_s1;
      c_q <= c_s1;
      d_q <= d_s1;
      e_q <= {e_high, e_low_s1[HALF-1:0]};
      f_q <= f_s1;
      g_q <= g_s1;
      h_q <= prep_load ? init_h : h_s1;
    end
    hkw_q  <= {hkw_high, hkw_low_s1[HALF-1:0]};
    k_q    <= CM_SHA256_K[2047-WORD*k_index-:WORD];
    prep_q <= prep_load;
  end

  assign state_q = {a_q, b_q, c_q, d_q, e_q, f_q, g_q, h_q};

endmodule
