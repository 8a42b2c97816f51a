// Job control and chaining value of one hash context.
`include "cm_widths.vh"

module cm_cnd_ctx (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          at_s2,      // this context is in round stage 2
    input  wire                          take,       // copy the picked sfe head block now
    input  wire                          take_last,
    input  wire [         `CM_SRC_W-1:0] take_src,
    input  wire [        `CM_SLOT_W-1:0] take_slot,
    input  wire [      `CM_DIGEST_W-1:0] mid_data,   // midstate of take_src
    input  wire                          kat_start,
    input  wire                          kat_clear,
    input  wire [      `CM_DIGEST_W-1:0] fin_out,
    input  wire [`CM_NSRC*`CM_NSLOT-1:0] quar,
    input  wire                          accept,     // the pool took this context's digest
    output wire                          free,       // may take a block in this cycle
    output wire                          idle,
    output wire                          done,
    output wire                          kat_done,
    output wire                          prep_load,  // next pass of this context prepares a block
    output wire [                  31:0] init_h,     // word h of the chaining value being loaded
    output wire [                   5:0] k_index,    // K needed in the next pass
    output wire [          `CM_NSRC-1:0] b0_busy,    // one-hot source of a block 0 in flight
    output wire                          load_hc,
    output wire                          win_load,
    output wire [                   1:0] win_sel,
    output wire                          win_hold,
    output wire                          mid_write,
    output wire                          drop,
    output wire [                   1:0] src,
    output wire [                   1:0] slot,
    output wire [      `CM_DIGEST_W-1:0] hc
);

  // The shared include file holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each module uses only some of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_sha256.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ST_IDLE = 3'd0;
  localparam ST_PREP = 3'd1;
  localparam ST_ROUND = 3'd2;
  localparam ST_FIN = 3'd3;
  localparam ST_DONE = 3'd4;
  localparam ST_KAT_DONE = 3'd5;

  localparam JOB_B0 = 2'd0;
  localparam JOB_B1 = 2'd1;
  localparam JOB_KAT = 2'd2;

  localparam STEP_BLK0 = 2'd0;
  localparam STEP_BLK1 = 2'd1;
  localparam STEP_PAD = 2'd2;

  localparam WIN_SFE = 2'd0;
  localparam WIN_KAT0 = 2'd1;
  localparam WIN_KAT1 = 2'd2;
  localparam WIN_PAD = 2'd3;

  localparam LAST_ROUND = 6'd63;

  reg  [            2:0] state_q;
  reg  [            1:0] job_q;
  reg  [            1:0] step_q;
  reg  [            5:0] rnd_q;
  reg  [   CM_SRC_W-1:0] src_q;
  reg  [  CM_SLOT_W-1:0] slot_q;
  reg  [CM_DIGEST_W-1:0] hc_q;

  // STEP DECODE
  wire                   fin_now;
  wire                   fin_blk0_job;
  wire                   fin_next_blk;
  wire                   fin_last;
  wire                   quar_hit;
  wire                   kat_go;

  assign fin_now      = at_s2 && (state_q == ST_FIN);
  assign fin_blk0_job = fin_now && (job_q == JOB_B0);
  assign fin_next_blk = fin_now && (job_q != JOB_B0) && (step_q != STEP_PAD);
  assign fin_last     = fin_now && (job_q != JOB_B0) && (step_q == STEP_PAD);
  assign quar_hit     = quar[{src_q, slot_q}];
  assign kat_go       = at_s2 && kat_start && (state_q == ST_IDLE);

  assign free         = at_s2 && ((state_q == ST_IDLE) || (state_q == ST_FIN && job_q == JOB_B0));

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      job_q   <= JOB_B0;
      step_q  <= STEP_BLK0;
      rnd_q   <= 6'd0;
      src_q   <= 2'd0;
      slot_q  <= 2'd0;
    end else begin
      if (take) begin
        state_q <= ST_PREP;
        job_q   <= take_last ? JOB_B1 : JOB_B0;
        step_q  <= take_last ? STEP_BLK1 : STEP_BLK0;
        src_q   <= take_src;
        slot_q  <= take_slot;
      end else if (kat_go) begin
        state_q <= ST_PREP;
        job_q   <= JOB_KAT;
        step_q  <= STEP_BLK0;
      end else if (at_s2) begin
        case (state_q)
          ST_PREP: begin
            state_q <= ST_ROUND;
            rnd_q   <= 6'd0;
          end
          ST_ROUND: begin
            rnd_q <= rnd_q + 6'd1;
            if (rnd_q == LAST_ROUND) begin
              state_q <= ST_FIN;
            end
          end
          ST_FIN: begin
            if (job_q == JOB_B0) begin
              state_q <= ST_IDLE;
            end else if (step_q != STEP_PAD) begin
              state_q <= ST_PREP;
              step_q  <= step_q + 2'd1;
            end else if (job_q == JOB_KAT) begin
              state_q <= ST_KAT_DONE;
            end else if (quar_hit) begin
              state_q <= ST_IDLE;
            end else begin
              state_q <= ST_DONE;
            end
          end
          default: ;
        endcase
      end

      if (accept) begin
        state_q <= ST_IDLE;
      end
      if (kat_clear && state_q == ST_KAT_DONE) begin
        state_q <= ST_IDLE;
      end
    end
  end

  // CHAINING VALUE
  wire [CM_DIGEST_W-1:0] hc_next;

  assign hc_next = take ? (take_last ? mid_data : CM_SHA256_IV) : kat_go ? CM_SHA256_IV : fin_out;

  always @(posedge clk) begin
    if (take || kat_go || fin_now) begin
      hc_q <= hc_next;
    end
  end

  // OUTPUTS
  assign idle = (state_q == ST_IDLE);
  assign done = (state_q == ST_DONE);
  assign kat_done = (state_q == ST_KAT_DONE);
  assign prep_load = take || kat_go || fin_next_blk;
  assign init_h = hc_next[31:0];
  assign k_index = (state_q == ST_PREP) ? 6'd1 : (state_q == ST_ROUND) ? rnd_q + 6'd2 : 6'd0;
  assign b0_busy = (job_q == JOB_B0 && state_q != ST_IDLE) ? (4'b0001 << src_q) : 4'b0000;

  assign load_hc = at_s2 && (state_q == ST_PREP);
  assign win_hold = load_hc;
  assign win_load = take || kat_go || fin_next_blk;
  assign win_sel   = take ? WIN_SFE :
                     kat_go ? WIN_KAT0 :
                     (job_q == JOB_KAT && step_q == STEP_BLK0) ? WIN_KAT1 : WIN_PAD;

  assign mid_write = fin_blk0_job;
  assign drop = fin_last && (job_q == JOB_B1) && quar_hit;
  assign src = src_q;
  assign slot = slot_q;
  assign hc = hc_q;

endmodule
