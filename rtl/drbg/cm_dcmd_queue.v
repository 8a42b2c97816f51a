// Command checks and the two descriptor slots of every instance.
`include "cm_drbg_widths.vh"

module cm_dcmd_queue (
    input wire clk,
    input wire rst_n,

    input wire [`CM_DRBG_NFUNC-1:0] flr_req,
    input wire [`CM_DRBG_NFUNC-1:0] flr_done,
    input wire                      dkat_fail,

    // CLOSED COMMAND
    input wire                        chk_valid,
    input wire                        chk_selftest,
    input wire [   `CM_DRBG_OP_W-1:0] chk_op,
    input wire [ `CM_DRBG_INST_W-1:0] chk_inst,
    input wire [  `CM_DRBG_TAG_W-1:0] chk_tag,
    input wire [`CM_DRBG_COUNT_W-1:0] chk_count,
    input wire                        chk_pr,
    input wire                        chk_str,
    input wire                        chk_bad,

    // OUTCOME
    output wire                         refuse_valid,
    output wire [`CM_DRBG_STATUS_W-1:0] refuse_status,
    output wire                         port_taken,     // a port command was taken

    // SOURCE SLOTS
    output wire [`CM_DRBG_SLOT_W-1:0] port_stage_slot,
    output wire [`CM_DRBG_SLOT_W-1:0] kat_stage_slot,

    // SEQUENCER
    output wire [`CM_DRBG_NINST-1:0] dcmd_dseq_pend,
    input wire dseq_dcmd_start_valid,
    input wire [`CM_DRBG_INST_W-1:0] dseq_dcmd_start_instance,
    output wire dcmd_dseq_desc_valid,
    output wire [`CM_DRBG_OP_W-1:0] dcmd_dseq_desc_op,
    output wire [`CM_DRBG_TAG_W-1:0] dcmd_dseq_desc_tag,
    output wire [`CM_DRBG_COUNT_W-1:0] dcmd_dseq_desc_count,
    output wire dcmd_dseq_desc_pr,
    output wire dcmd_dseq_desc_str,
    output wire [`CM_DRBG_SLOT_W-1:0] dcmd_dseq_desc_slot,
    input wire dseq_dcmd_done_valid,
    input wire [`CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance,

    // STATE
    output wire [2*`CM_DRBG_NINST-1:0] held,  // commands held, 2 bits per instance
    output wire held_none,
    output wire kat_room,
    output wire [`CM_DRBG_NFUNC-1:0] dcmd_flr_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NINST = CM_DRBG_NINST;
  localparam NPOS = 2 * NINST;
  localparam IDX_W = CM_DRBG_INST_W + 1;
  localparam DESC_W = CM_DRBG_OP_W + CM_DRBG_TAG_W + CM_DRBG_COUNT_W + 2;
  localparam PAD = (1 << CM_DRBG_INST_W) - CM_DRBG_NFUNC;
  localparam [CM_DRBG_SLOT_W-1:0] PORT_STAGE_RESET = NPOS;
  localparam [CM_DRBG_SLOT_W-1:0] KAT_STAGE_RESET = NPOS + 1;
  localparam [1:0] FULL = CM_DRBG_HELD[1:0];

  // INSTANCE STATE
  reg [1:0] count_q[0:NINST-1];
  reg [NINST-1:0] head_q;
  reg [NINST-1:0] run_q;
  reg [DESC_W-1:0] desc_q[0:NPOS-1];
  reg [CM_DRBG_SLOT_W-1:0] slot_q[0:NPOS-1];
  reg [CM_DRBG_SLOT_W-1:0] port_stage_q;
  reg [CM_DRBG_SLOT_W-1:0] kat_stage_q;

  wire [NINST-1:0] full_vec;
  wire [(1<<CM_DRBG_INST_W)-1:0] full_ext = {{(PAD - 1) {1'b0}}, full_vec};
  wire [(1<<CM_DRBG_INST_W)-1:0] flr_ext = {{PAD{1'b0}}, flr_req | flr_done};

  // CHECKS
  // The format check comes from the parser. Test commands skip the rest,
  // because the self-test must run while an old failure stands and the test
  // source is held back instead of being refused BUSY.
  wire failed = !chk_selftest && dkat_fail;
  wire aborted = !chk_selftest && flr_ext[chk_inst];
  wire busy = full_ext[chk_inst];
  wire take = chk_valid && !chk_bad && !failed && !aborted && !busy;

  reg [CM_DRBG_STATUS_W-1:0] status;

  always @(*) begin
    if (chk_bad) begin
      status = CM_DRBG_ST_BAD;
    end else if (failed) begin
      status = CM_DRBG_ST_FAILED;
    end else if (aborted) begin
      status = CM_DRBG_ST_ABORTED;
    end else begin
      status = CM_DRBG_ST_BUSY;
    end
  end

  assign refuse_valid  = chk_valid && !chk_selftest && !take;
  assign refuse_status = status;
  assign port_taken    = take && !chk_selftest;

  // TAKE
  // A command's string was written to its source's staging slot. On a take
  // the staging slot becomes the command's slot, and the free slot of the
  // position it fills becomes the new staging slot. Slot numbers therefore
  // move between instances, and only the descriptor tells where a string is.
  wire take_pos = head_q[chk_inst] ^ count_q[chk_inst][0];
  wire [IDX_W-1:0] take_idx = {chk_inst, take_pos};
  wire [CM_DRBG_SLOT_W-1:0] stage_slot = chk_selftest ? kat_stage_q : port_stage_q;

  always @(posedge clk) begin
    if (take) begin
      desc_q[take_idx] <= {chk_op, chk_tag, chk_count, chk_pr, chk_str};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_stage_q <= PORT_STAGE_RESET;
      kat_stage_q  <= KAT_STAGE_RESET;
    end else if (take && chk_selftest) begin
      kat_stage_q <= slot_q[take_idx];
    end else if (take) begin
      port_stage_q <= slot_q[take_idx];
    end
  end

  assign port_stage_slot = port_stage_q;
  assign kat_stage_slot  = kat_stage_q;

  // PER INSTANCE
  genvar i;
  generate
    for (i = 0; i < NINST; i = i + 1) begin : g_inst
      localparam [CM_DRBG_INST_W-1:0] INST = i;
      localparam [IDX_W-1:0] POS0 = 2 * i;
      localparam [IDX_W-1:0] POS1 = 2 * i + 1;

      wire flr_i;
      wire take_i = take && (chk_inst == INST);
      wire start_i = dseq_dcmd_start_valid && (dseq_dcmd_start_instance == INST);
      wire done_i = dseq_dcmd_done_valid && (dseq_dcmd_done_instance == INST) &&
          (count_q[i] != 2'd0);

      if (i < CM_DRBG_NFUNC) begin : g_flr
        assign flr_i = flr_req[i];
        assign dcmd_flr_done[i] = flr_req[i] && (count_q[i] == 2'd0);
      end else begin : g_kat
        assign flr_i = 1'b0;
      end

      // An FLR drops both commands at once, without responses.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[i] <= 2'd0;
          head_q[i]  <= 1'b0;
          run_q[i]   <= 1'b0;
        end else if (flr_i) begin
          count_q[i] <= 2'd0;
          run_q[i]   <= 1'b0;
        end else begin
          if (take_i && !done_i) begin
            count_q[i] <= count_q[i] + 2'd1;
          end else if (done_i && !take_i) begin
            count_q[i] <= count_q[i] - 2'd1;
          end
          if (done_i) begin
            head_q[i] <= !head_q[i];
            run_q[i]  <= 1'b0;
          end else if (start_i) begin
            run_q[i] <= 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q[2*i]   <= POS0;
          slot_q[2*i+1] <= POS1;
        end else if (take) begin
          if (take_idx == POS0) begin
            slot_q[2*i] <= stage_slot;
          end
          if (take_idx == POS1) begin
            slot_q[2*i+1] <= stage_slot;
          end
        end
      end

      assign full_vec[i] = (count_q[i] == FULL);
      assign dcmd_dseq_pend[i] = (count_q[i] != 2'd0) && !run_q[i];
      assign held[2*i+:2] = count_q[i];
    end
  endgenerate

  // DESCRIPTOR
  wire [IDX_W-1:0] start_idx = {dseq_dcmd_start_instance, head_q[dseq_dcmd_start_instance]};

  reg desc_valid_q;
  reg [DESC_W-1:0] desc_out_q;
  reg [CM_DRBG_SLOT_W-1:0] desc_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= dseq_dcmd_start_valid;
    end
  end

  always @(posedge clk) begin
    if (dseq_dcmd_start_valid) begin
      desc_out_q  <= desc_q[start_idx];
      desc_slot_q <= slot_q[start_idx];
    end
  end

  assign dcmd_dseq_desc_valid = desc_valid_q;
  assign {dcmd_dseq_desc_op, dcmd_dseq_desc_tag, dcmd_dseq_desc_count, dcmd_dseq_desc_pr,
          dcmd_dseq_desc_str} = desc_out_q;
  assign dcmd_dseq_desc_slot = desc_slot_q;

  // SUMMARY
  assign held_none = !(|held);
  assign kat_room = (count_q[NINST-1] == 2'd0) ||
      ((count_q[NINST-1] == 2'd1) && !(chk_valid && chk_selftest));

endmodule
