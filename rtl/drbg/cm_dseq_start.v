// Command start: round-robin pick of a waiting command, its descriptor and the decision on its first step.
`include "cm_drbg_widths.vh"

module cm_dseq_start (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // COMMAND INTAKE
    input  wire [  `CM_DRBG_NINST-1:0] dcmd_dseq_pend,
    output wire                        dseq_dcmd_start_valid,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance,
    input  wire                        dcmd_dseq_desc_valid,
    input  wire [   `CM_DRBG_OP_W-1:0] dcmd_dseq_desc_op,
    input  wire [  `CM_DRBG_TAG_W-1:0] dcmd_dseq_desc_tag,
    input  wire [`CM_DRBG_COUNT_W-1:0] dcmd_dseq_desc_count,
    input  wire                        dcmd_dseq_desc_pr,
    input  wire                        dcmd_dseq_desc_str,
    input  wire [ `CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot,
    input  wire [  `CM_DRBG_CTR_W-1:0] dcmd_interval,

    // SEED REQUESTS
    output wire                       dseq_dseed_req_valid,
    output wire [`CM_DRBG_INST_W-1:0] dseq_dseed_req_instance,

    // TABLES
    input  wire [                  `CM_DRBG_NINST-1:0] start_ok,
    input  wire [`CM_DRBG_NINST*`CM_DRBG_ISTATE_W-1:0] istate_flat,
    output wire [                 `CM_DRBG_INST_W-1:0] count_rd_instance,
    input  wire [                  `CM_DRBG_CTR_W-1:0] count_rd,
    output wire                                        pick_valid,
    output wire [                 `CM_DRBG_INST_W-1:0] pick_instance,
    output wire                                        dec_valid,
    output wire [                 `CM_DRBG_INST_W-1:0] dec_instance,
    output reg  [                `CM_DSEQ_PHASE_W-1:0] dec_phase,
    output reg  [                 `CM_DSEQ_KIND_W-1:0] dec_kind,
    output reg  [               `CM_DRBG_STATUS_W-1:0] dec_status,
    output wire [                  `CM_DRBG_TAG_W-1:0] dec_tag,
    output wire [                `CM_DRBG_COUNT_W-1:0] dec_count,
    output wire                                        dec_str,
    output wire [                 `CM_DRBG_SLOT_W-1:0] dec_slot,
    output reg                                         dec_zero,
    output wire                                        busy
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;

  wire [N-1:0] flr = {1'b0, flr_req};

  // ROUND ROBIN PICK
  reg [N-1:0] above_q;  // instances after the last one picked
  wire [N-1:0] request = dcmd_dseq_pend & start_ok & ~flr;
  wire [N-1:0] request_above = request & above_q;
  wire [N-1:0] pool = (|request_above) ? request_above : request;
  wire [N-1:0] grant = pool & ~(pool - 1'b1);
  reg [CM_DRBG_INST_W-1:0] grant_index;
  integer i;

  always @(*) begin
    grant_index = {CM_DRBG_INST_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_index = grant_index | i[CM_DRBG_INST_W-1:0];
      end
    end
  end

  assign pick_valid    = |request;
  assign pick_instance = grant_index;

  // START PULSE
  reg                      start_q;
  reg [CM_DRBG_INST_W-1:0] start_instance_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q          <= {N{1'b0}};
      start_q          <= 1'b0;
      start_instance_q <= {CM_DRBG_INST_W{1'b0}};
    end else begin
      start_q <= pick_valid;
      if (pick_valid) begin
        above_q          <= ~((grant << 1) - 1'b1);
        start_instance_q <= grant_index;
      end
    end
  end

  // A start is held back when the FLR of its instance begins in that cycle.
  wire start_fire = start_q && !flr[start_instance_q];

  assign dseq_dcmd_start_valid    = start_fire;
  assign dseq_dcmd_start_instance = start_instance_q;
  assign count_rd_instance        = start_instance_q;

  // DESCRIPTOR
  reg                       desc_due_q;
  reg [ CM_DRBG_INST_W-1:0] desc_instance_q;
  reg [  CM_DRBG_CTR_W-1:0] count_q;
  reg                       eval_q;
  reg [ CM_DRBG_INST_W-1:0] eval_instance_q;
  reg [   CM_DRBG_OP_W-1:0] eval_op_q;
  reg [  CM_DRBG_TAG_W-1:0] eval_tag_q;
  reg [CM_DRBG_COUNT_W-1:0] eval_count_q;
  reg                       eval_pr_q;
  reg                       eval_str_q;
  reg [ CM_DRBG_SLOT_W-1:0] eval_slot_q;
  reg                       eval_due_q;  // reseed counter above the interval or stopped

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_due_q      <= 1'b0;
      desc_instance_q <= {CM_DRBG_INST_W{1'b0}};
      eval_q          <= 1'b0;
      eval_instance_q <= {CM_DRBG_INST_W{1'b0}};
      eval_op_q       <= {CM_DRBG_OP_W{1'b0}};
      eval_pr_q       <= 1'b0;
      eval_str_q      <= 1'b0;
      eval_due_q      <= 1'b0;
    end else begin
      desc_due_q      <= start_fire;
      desc_instance_q <= start_instance_q;
      eval_q          <= desc_due_q && dcmd_dseq_desc_valid && !flr[desc_instance_q];
      if (desc_due_q) begin
        eval_instance_q <= desc_instance_q;
        eval_op_q <= dcmd_dseq_desc_op;
        eval_pr_q <= dcmd_dseq_desc_pr;
        eval_str_q <= dcmd_dseq_desc_str;
        // The self-test instance never reseeds for the interval, so a rerun
        // passes whatever RESEED_INTERVAL holds. A counter stopped at all ones
        // reseeds whatever the interval, because it can no longer pass it.
        eval_due_q      <= (count_q > dcmd_interval || &count_q) &&
            desc_instance_q != CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
      end
    end
  end

  // The slot's upper bits repeat the instance.
  always @(posedge clk) begin
    if (start_fire) begin
      count_q <= count_rd;
    end
    if (desc_due_q) begin
      eval_tag_q   <= dcmd_dseq_desc_tag;
      eval_count_q <= dcmd_dseq_desc_count;
      eval_slot_q  <= dcmd_dseq_desc_slot;
    end
  end


  // DECISION
  wire [CM_DRBG_ISTATE_W-1:0] istate = istate_flat[eval_instance_q*CM_DRBG_ISTATE_W+:CM_DRBG_ISTATE_W];
  wire failed = istate == CM_DRBG_IS_FAILED;
  wire ready = istate == CM_DRBG_IS_READY;
  wire selftest = eval_instance_q == CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
  reg seed_want;

  always @(*) begin
    dec_phase  = CM_DSEQ_PH_WAIT;
    dec_kind   = CM_DSEQ_PK_STATUS;
    dec_status = CM_DRBG_ST_OK;
    dec_zero   = 1'b0;
    seed_want  = 1'b0;
    case (eval_op_q)
      CM_DRBG_OP_UNINST: begin
        dec_zero = 1'b1;
      end
      CM_DRBG_OP_INST: begin
        // A double error in row 33 must not stop every later self-test, so
        // the self-test instance starts afresh even when it has failed.
        if (failed && !selftest) begin
          dec_status = CM_DRBG_ST_FAILED;
        end else begin
          dec_phase = CM_DSEQ_PH_SEED;
          dec_kind  = CM_DSEQ_PK_INST;
          seed_want = 1'b1;
        end
      end
      CM_DRBG_OP_RESEED, CM_DRBG_OP_GEN: begin
        if (failed) begin
          dec_status = CM_DRBG_ST_FAILED;
        end else if (!ready) begin
          dec_status = CM_DRBG_ST_NOT_INST;
        end else if (eval_op_q == CM_DRBG_OP_RESEED) begin
          dec_phase = CM_DSEQ_PH_SEED;
          dec_kind  = CM_DSEQ_PK_RESEED;
          seed_want = 1'b1;
        end else if (eval_pr_q || eval_due_q) begin
          dec_phase = CM_DSEQ_PH_SEED;
          dec_kind  = CM_DSEQ_PK_GRESEED;
          seed_want = 1'b1;
        end else if (eval_str_q) begin
          dec_kind = CM_DSEQ_PK_PRE;
        end else begin
          dec_kind = CM_DSEQ_PK_GEN;
        end
      end
      default: begin
        dec_status = CM_DRBG_ST_BAD;
      end
    endcase
  end

  assign dec_valid    = eval_q && !flr[eval_instance_q];
  assign dec_instance = eval_instance_q;
  assign dec_tag      = eval_tag_q;
  assign dec_count    = eval_count_q;
  assign dec_str      = eval_str_q;
  assign dec_slot     = eval_slot_q;

  // SEED REQUEST
  reg                      seed_q;
  reg [CM_DRBG_INST_W-1:0] seed_instance_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q          <= 1'b0;
      seed_instance_q <= {CM_DRBG_INST_W{1'b0}};
    end else begin
      seed_q <= dec_valid && seed_want;
      if (dec_valid) begin
        seed_instance_q <= eval_instance_q;
      end
    end
  end

  assign dseq_dseed_req_valid    = seed_q && !flr[seed_instance_q];
  assign dseq_dseed_req_instance = seed_instance_q;

  assign busy = start_q || desc_due_q || eval_q;

endmodule
