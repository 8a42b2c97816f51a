// AES-256 encryption pipeline, one block per cycle, each block with its own key.
`include "cm_drbg_widths.vh"

module cm_daes #(
    parameter META_W = `CM_DRBG_META_W
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dseq_daes_valid,
    input  wire [  `CM_DRBG_KEY_W-1:0] dseq_daes_key,
    input  wire [`CM_DRBG_BLOCK_W-1:0] dseq_daes_block,
    input  wire [          META_W-1:0] dseq_daes_meta,
    output wire                        daes_dseq_valid,
    output wire [`CM_DRBG_BLOCK_W-1:0] daes_dseq_block,
    output wire [          META_W-1:0] daes_dseq_meta
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLOCK_W = CM_DRBG_BLOCK_W;
  localparam KEY_W = CM_DRBG_KEY_W;
  localparam ROUNDS = 14;
  localparam STAGES = ROUNDS + 1;  // input register and one stage per round

  // INPUT REGISTER
  reg [BLOCK_W-1:0] state_s0;
  reg [  KEY_W-1:0] window_s0;

  always @(posedge clk) begin
    state_s0  <= dseq_daes_block ^ dseq_daes_key[KEY_W-1:BLOCK_W];
    window_s0 <= dseq_daes_key;
  end

  // ROUND STAGES
  // Stage r holds round keys r - 1 and r in its window, so round r + 1 takes
  // the lower half and the key step beside it makes round key r + 1.
  wire [BLOCK_W-1:0] state [  0:ROUNDS];
  wire [  KEY_W-1:0] window[0:ROUNDS-1];

  assign state[0]  = state_s0;
  assign window[0] = window_s0;

  genvar r;
  generate
    for (r = 1; r <= ROUNDS; r = r + 1) begin : g_stage
      cm_daes_round #(
          .MIX(r < ROUNDS)
      ) u_round (
          .clk      (clk),
          .state_in (state[r-1]),
          .round_key(window[r-1][BLOCK_W-1:0]),
          .state_q  (state[r])
      );

      if (r < ROUNDS) begin : g_key
        cm_daes_key #(
            .ROTATE((r + 1) % 2 == 0),
            .RCON  (8'h01 << ((r + 1) / 2 - 1))
        ) u_key (
            .clk      (clk),
            .window_in(window[r-1]),
            .window_q (window[r])
        );
      end
    end
  endgenerate

  // VALID AND META
  reg [       STAGES-1:0] valid_q;
  reg [STAGES*META_W-1:0] meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], dseq_daes_valid};
    end
  end

  always @(posedge clk) begin
    meta_q <= {meta_q[(STAGES-1)*META_W-1:0], dseq_daes_meta};
  end

  assign daes_dseq_valid = valid_q[STAGES-1];
  assign daes_dseq_block = state[ROUNDS];
  assign daes_dseq_meta  = meta_q[STAGES*META_W-1-:META_W];

endmodule
