// Known-answer self-test of the AES pipeline and of the reserved instance.
`include "cm_drbg_widths.vh"

module cm_dkat (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          dstate_init_done,
    input  wire                          dcmd_kat_run,
    input  wire                          engine_idle,
    // Test commands
    output wire                          dkat_dcmd_valid,
    input  wire                          dcmd_dkat_ready,
    output wire [  `CM_DRBG_BLOCK_W-1:0] dkat_dcmd_data,
    output wire                          dkat_dcmd_sop,
    output wire                          dkat_dcmd_eop,
    // Test seeds
    input  wire                          dseed_dkat_req_valid,
    input  wire                          dseed_dkat_req_gen,
    output wire                          dkat_dseed_valid,
    output wire [  `CM_DRBG_BLOCK_W-1:0] dkat_dseed_data,
    output wire                          dkat_dseed_last,
    output wire [`CM_DRBG_SEED_ST_W-1:0] dkat_dseed_status,
    output wire                          dkat_dseed_gen,
    // Test responses
    input  wire                          drsp_dkat_valid,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] drsp_dkat_data,
    input  wire                          drsp_dkat_last,
    input  wire [ `CM_DRBG_STATUS_W-1:0] drsp_dkat_status,
    // Raw AES block
    output wire                          dkat_dseq_valid,
    input  wire                          dseq_dkat_ready,
    output wire [    `CM_DRBG_KEY_W-1:0] dkat_dseq_key,
    output wire [  `CM_DRBG_BLOCK_W-1:0] dkat_dseq_block,
    input  wire                          dseq_dkat_valid,
    input  wire [  `CM_DRBG_BLOCK_W-1:0] dseq_dkat_block,
    // Result
    output wire                          dkat_busy,
    output wire                          dkat_fail,
    output wire                          dkat_err_valid
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  `include "cm_drbg_kat.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLOCK_W = CM_DRBG_BLOCK_W;
  localparam SEED_W = CM_DRBG_SEED_W;
  localparam GEN_BLOCKS = 2;

  // A run that has not ended after this many cycles fails, so that cmd_ready
  // still rises within 2,000 cycles of reset when a response never comes.
  localparam LIMIT = 1500;
  localparam LIMIT_W = 11;

  // PHASES
  localparam PHASE_W = 3;
  localparam PH_IDLE = 3'd0;
  localparam PH_INIT = 3'd1;  // state store zeroing after reset
  localparam PH_AES = 3'd2;  // raw block offered
  localparam PH_AES_WAIT = 3'd3;
  localparam PH_CMD = 3'd4;  // command beats offered
  localparam PH_RSP = 3'd5;

  // STEPS, bit 0 set on the generates
  localparam ST_INST = 2'd0;
  localparam ST_GEN1 = 2'd1;
  localparam ST_RESEED = 2'd2;
  localparam ST_GEN2 = 2'd3;

  reg  [PHASE_W-1:0] phase_q;
  reg  [        1:0] step_q;
  reg  [        1:0] beat_q;  // command beat
  reg  [        1:0] rsp_beat_q;  // response beat, stops at 2
  reg  [LIMIT_W-1:0] watch_q;
  reg                bad_q;  // a check of this run has failed
  reg                fail_q;
  reg                err_valid_q;

  wire               busy;
  wire               is_gen;

  assign busy   = phase_q != PH_IDLE;
  assign is_gen = step_q[0];

  // COMMAND BEATS
  reg  [BLOCK_W-1:0] first_beat;
  reg  [ SEED_W-1:0] step_string;
  reg  [BLOCK_W-1:0] cmd_data;
  wire [        1:0] last_beat;

  always @(*) begin
    first_beat = {BLOCK_W{1'b0}};
    case (step_q)
      ST_INST:   first_beat[CM_DRBG_F_OP_LO+:CM_DRBG_OP_W] = CM_DRBG_OP_INST;
      ST_RESEED: first_beat[CM_DRBG_F_OP_LO+:CM_DRBG_OP_W] = CM_DRBG_OP_RESEED;
      default:   first_beat[CM_DRBG_F_OP_LO+:CM_DRBG_OP_W] = CM_DRBG_OP_GEN;
    endcase
    first_beat[CM_DRBG_F_INST_LO+:CM_DRBG_INST_W] = CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
    first_beat[CM_DRBG_F_TAG_LO+:CM_DRBG_TAG_W]   = {{(CM_DRBG_TAG_W - 2) {1'b0}}, step_q};
    if (is_gen) begin
      first_beat[CM_DRBG_F_COUNT_LO+:CM_DRBG_COUNT_W] = GEN_BLOCKS[CM_DRBG_COUNT_W-1:0];
    end
    first_beat[CM_DRBG_F_STR] = step_q != ST_GEN1;
  end

  always @(*) begin
    case (step_q)
      ST_INST:   step_string = CM_DRBG_KAT_PERS;
      ST_RESEED: step_string = CM_DRBG_KAT_ADD1;
      ST_GEN2:   step_string = CM_DRBG_KAT_ADD2;
      default:   step_string = {SEED_W{1'b0}};
    endcase
  end

  always @(*) begin
    case (beat_q)
      2'd0:    cmd_data = first_beat;
      2'd1:    cmd_data = step_string[SEED_W-1-:BLOCK_W];
      2'd2:    cmd_data = step_string[SEED_W-1-BLOCK_W-:BLOCK_W];
      default: cmd_data = step_string[BLOCK_W-1:0];
    endcase
  end

  assign last_beat       = (step_q == ST_GEN1) ? 2'd0 : CM_DRBG_STR_BEATS[1:0];

  assign dkat_dcmd_valid = phase_q == PH_CMD;
  assign dkat_dcmd_data  = cmd_data;
  assign dkat_dcmd_sop   = beat_q == 2'd0;
  assign dkat_dcmd_eop   = beat_q == last_beat;

  // RAW BLOCK
  assign dkat_dseq_valid = phase_q == PH_AES;
  assign dkat_dseq_key   = CM_DRBG_KAT_AES_KEY;
  assign dkat_dseq_block = CM_DRBG_KAT_AES_PLAIN;

  // RESPONSE CHECKS
  // A generate answers with its two blocks, OK on both and last on the
  // second. Instantiate and reseed answer with one OK beat, whose data is not
  // looked at.
  reg  [BLOCK_W-1:0] expect_block;
  wire               rsp_final;
  wire               rsp_bad;
  wire               aes_bad;
  wire               stray_bad;

  always @(*) begin
    case ({
      step_q[1], rsp_beat_q[0]
    })
      2'b00:   expect_block = CM_DRBG_KAT_GEN1[2*BLOCK_W-1:BLOCK_W];
      2'b01:   expect_block = CM_DRBG_KAT_GEN1[BLOCK_W-1:0];
      2'b10:   expect_block = CM_DRBG_KAT_GEN2[2*BLOCK_W-1:BLOCK_W];
      default: expect_block = CM_DRBG_KAT_GEN2[BLOCK_W-1:0];
    endcase
  end

  assign rsp_final = phase_q == PH_RSP && drsp_dkat_valid && drsp_dkat_last;

  assign rsp_bad = phase_q == PH_RSP && drsp_dkat_valid &&
      (drsp_dkat_status != CM_DRBG_ST_OK ||
       rsp_beat_q > {1'b0, is_gen} ||
       drsp_dkat_last != (rsp_beat_q == {1'b0, is_gen}) ||
       (is_gen && drsp_dkat_data != expect_block));

  assign aes_bad = phase_q == PH_AES_WAIT && dseq_dkat_valid &&
      dseq_dkat_block != CM_DRBG_KAT_AES_CIPHER;

  assign stray_bad = busy &&
      ((drsp_dkat_valid && phase_q != PH_RSP) ||
       (dseq_dkat_valid && phase_q != PH_AES_WAIT));

  // SEED ANSWERS
  // The instantiate and the reseed each fetch one seed, answered at once in
  // three consecutive beats. Any other request gets one EMPTY beat, which
  // fails the command and, during a run, the self-test.
  reg                seed_valid_q;
  reg  [        1:0] seed_beat_q;
  reg                seed_gen_q;
  reg                seed_ok_q;
  reg                seed_second_q;  // seed of the reseed
  reg  [        1:0] seed_given_q;  // per run, instantiate and reseed seeds
  reg  [BLOCK_W-1:0] seed_data;
  wire               seed_expected;
  wire               seed_bad;

  assign seed_expected = (phase_q == PH_CMD || phase_q == PH_RSP) && !is_gen &&
      !seed_given_q[step_q[1]];
  assign seed_bad = busy && dseed_dkat_req_valid && (seed_valid_q || !seed_expected);

  always @(*) begin
    case ({
      seed_second_q, seed_beat_q
    })
      3'b000:  seed_data = CM_DRBG_KAT_SEED1[SEED_W-1-:BLOCK_W];
      3'b001:  seed_data = CM_DRBG_KAT_SEED1[SEED_W-1-BLOCK_W-:BLOCK_W];
      3'b010:  seed_data = CM_DRBG_KAT_SEED1[BLOCK_W-1:0];
      3'b100:  seed_data = CM_DRBG_KAT_SEED2[SEED_W-1-:BLOCK_W];
      3'b101:  seed_data = CM_DRBG_KAT_SEED2[SEED_W-1-BLOCK_W-:BLOCK_W];
      3'b110:  seed_data = CM_DRBG_KAT_SEED2[BLOCK_W-1:0];
      default: seed_data = {BLOCK_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q  <= 1'b0;
      seed_beat_q   <= 2'd0;
      seed_gen_q    <= 1'b0;
      seed_ok_q     <= 1'b0;
      seed_second_q <= 1'b0;
      seed_given_q  <= 2'b00;
    end else begin
      if (seed_valid_q) begin
        seed_beat_q <= seed_beat_q + 2'd1;
        if (!seed_ok_q || seed_beat_q == 2'd2) seed_valid_q <= 1'b0;
      end else if (dseed_dkat_req_valid) begin
        seed_valid_q  <= 1'b1;
        seed_beat_q   <= 2'd0;
        seed_gen_q    <= dseed_dkat_req_gen;
        seed_ok_q     <= seed_expected;
        seed_second_q <= step_q[1];
        if (seed_expected) seed_given_q[step_q[1]] <= 1'b1;
      end
      if (!busy) seed_given_q <= 2'b00;
    end
  end

  assign dkat_dseed_valid  = seed_valid_q;
  assign dkat_dseed_data   = seed_ok_q ? seed_data : {BLOCK_W{1'b0}};
  assign dkat_dseed_last   = !seed_ok_q || seed_beat_q == 2'd2;
  assign dkat_dseed_status = seed_ok_q ? CM_DRBG_SEED_OK : CM_DRBG_SEED_EMPTY;
  assign dkat_dseed_gen    = seed_gen_q;

  // SEQUENCE
  wire run_start;
  wire timeout;
  wire run_end;
  wire run_bad;

  assign run_start = phase_q == PH_IDLE && dcmd_kat_run && engine_idle;
  assign timeout   = busy && watch_q == LIMIT[LIMIT_W-1:0] - 1'b1;
  assign run_end   = timeout || (rsp_final && step_q == ST_GEN2);
  assign run_bad   = bad_q || rsp_bad || aes_bad || stray_bad || seed_bad || timeout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= PH_INIT;
      step_q      <= ST_INST;
      beat_q      <= 2'd0;
      rsp_beat_q  <= 2'd0;
      watch_q     <= {LIMIT_W{1'b0}};
      bad_q       <= 1'b0;
      fail_q      <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      if (busy) begin
        watch_q <= watch_q + 1'b1;
        bad_q   <= run_bad;
      end

      if (run_end) begin
        phase_q     <= PH_IDLE;
        fail_q      <= run_bad;
        err_valid_q <= run_bad;
      end else begin
        case (phase_q)
          PH_IDLE: begin
            if (run_start) begin
              phase_q <= PH_AES;
              watch_q <= {LIMIT_W{1'b0}};
              bad_q   <= 1'b0;
            end
          end
          PH_INIT: begin
            if (dstate_init_done) phase_q <= PH_AES;
          end
          PH_AES: begin
            if (dseq_dkat_ready) phase_q <= PH_AES_WAIT;
          end
          PH_AES_WAIT: begin
            if (dseq_dkat_valid) begin
              phase_q <= PH_CMD;
              step_q  <= ST_INST;
              beat_q  <= 2'd0;
            end
          end
          PH_CMD: begin
            if (dcmd_dkat_ready) begin
              beat_q <= beat_q + 2'd1;
              if (dkat_dcmd_eop) begin
                phase_q    <= PH_RSP;
                rsp_beat_q <= 2'd0;
              end
            end
          end
          PH_RSP: begin
            if (drsp_dkat_valid && rsp_beat_q != 2'd2) rsp_beat_q <= rsp_beat_q + 2'd1;
            if (rsp_final) begin
              phase_q <= PH_CMD;
              step_q  <= step_q + 2'd1;
              beat_q  <= 2'd0;
            end
          end
          default: phase_q <= PH_IDLE;
        endcase
      end
    end
  end

  assign dkat_busy      = busy;
  assign dkat_fail      = fail_q;
  assign dkat_err_valid = err_valid_q;

endmodule
