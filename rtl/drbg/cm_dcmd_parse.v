// Command beat parser for one source, with the format check of a closed command.
`include "cm_drbg_widths.vh"

module cm_dcmd_parse #(
    parameter SELFTEST = 0  // test commands, always for instance 33
) (
    input wire clk,
    input wire rst_n,

    // BEATS
    input  wire                        beat_take,
    input  wire                        beat_sop,
    input  wire                        beat_eop,
    input  wire [`CM_DRBG_BLOCK_W-1:0] beat_data,
    output wire                        open,       // a command is open
    output wire                        str_next,   // the next beat taken is a string beat
    output wire                        dropped,    // beat taken with no command open and no sop

    // STRING WRITE
    input  wire [`CM_DRBG_SLOT_W-1:0] stage_slot,
    output wire                       wr_valid,
    output wire [                7:0] wr_row,

    // CLOSED COMMAND
    output wire                        close_valid,
    output wire [   `CM_DRBG_OP_W-1:0] close_op,
    output wire [ `CM_DRBG_INST_W-1:0] close_inst,
    output wire [  `CM_DRBG_TAG_W-1:0] close_tag,
    output wire [`CM_DRBG_COUNT_W-1:0] close_count,
    output wire                        close_pr,
    output wire                        close_str,
    output wire                        close_bad
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEATS_W = 3;
  localparam [BEATS_W-1:0] BEATS_MAX = 3'd5;  // more than four
  localparam [BEATS_W-1:0] BEATS_STR = 3'd4;
  localparam [CM_DRBG_INST_W-1:0] KAT_INST = CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];
  localparam [CM_DRBG_INST_W-1:0] LAST_INST = CM_DRBG_NFUNC - 1;
  localparam [CM_DRBG_COUNT_W-1:0] MAX_COUNT = CM_DRBG_MAX_COUNT[CM_DRBG_COUNT_W-1:0];

  // FIRST BEAT FIELDS
  wire [CM_DRBG_OP_W-1:0] beat_op = beat_data[CM_DRBG_F_OP_LO+:CM_DRBG_OP_W];
  wire [CM_DRBG_INST_W-1:0] beat_inst = SELFTEST ? KAT_INST :
      beat_data[CM_DRBG_F_INST_LO+:CM_DRBG_INST_W];
  wire [CM_DRBG_TAG_W-1:0] beat_tag = beat_data[CM_DRBG_F_TAG_LO+:CM_DRBG_TAG_W];
  wire [CM_DRBG_COUNT_W-1:0] beat_count = beat_data[CM_DRBG_F_COUNT_LO+:CM_DRBG_COUNT_W];
  wire beat_pr = beat_data[CM_DRBG_F_PR];
  wire beat_str = beat_data[CM_DRBG_F_STR];

  // OPEN COMMAND
  reg open_q;
  reg [BEATS_W-1:0] beats_q;
  reg [CM_DRBG_OP_W-1:0] op_q;
  reg [CM_DRBG_INST_W-1:0] inst_q;
  reg [CM_DRBG_TAG_W-1:0] tag_q;
  reg [CM_DRBG_COUNT_W-1:0] count_q;
  reg pr_q;
  reg str_q;

  wire first = beat_take && !open_q && beat_sop;
  wire later = beat_take && open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      beats_q <= {BEATS_W{1'b0}};
    end else begin
      if (first) begin
        open_q  <= !beat_eop;
        beats_q <= 3'd1;
      end else if (later) begin
        open_q <= !beat_eop;
        if (beats_q != BEATS_MAX) begin
          beats_q <= beats_q + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (first) begin
      op_q    <= beat_op;
      inst_q  <= beat_inst;
      tag_q   <= beat_tag;
      count_q <= beat_count;
      pr_q    <= beat_pr;
      str_q   <= beat_str;
    end
  end

  assign open = open_q;
  assign str_next = open_q && str_q && (beats_q <= 3'd3);
  assign dropped = beat_take && !open_q && !beat_sop;

  // STRING WRITE
  // Row 3 * slot + beat, with the multiply done as a shift and an add.
  wire [7:0] slot_row = {stage_slot, 1'b0} + {1'b0, stage_slot};
  wire [1:0] str_beat = beats_q[1:0] - 2'd1;

  assign wr_valid = later && str_next;
  assign wr_row   = slot_row + {6'd0, str_beat};

  // CLOSE
  reg close_valid_q;
  reg [CM_DRBG_OP_W-1:0] close_op_q;
  reg [CM_DRBG_INST_W-1:0] close_inst_q;
  reg [CM_DRBG_TAG_W-1:0] close_tag_q;
  reg [CM_DRBG_COUNT_W-1:0] close_count_q;
  reg close_pr_q;
  reg close_str_q;
  reg [BEATS_W-1:0] close_beats_q;

  wire closing = (first || later) && beat_eop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= closing;
    end
  end

  always @(posedge clk) begin
    if (closing && first) begin
      close_op_q    <= beat_op;
      close_inst_q  <= beat_inst;
      close_tag_q   <= beat_tag;
      close_count_q <= beat_count;
      close_pr_q    <= beat_pr;
      close_str_q   <= beat_str;
      close_beats_q <= 3'd1;
    end else if (closing) begin
      close_op_q    <= op_q;
      close_inst_q  <= inst_q;
      close_tag_q   <= tag_q;
      close_count_q <= count_q;
      close_pr_q    <= pr_q;
      close_str_q   <= str_q;
      close_beats_q <= (beats_q == BEATS_MAX) ? BEATS_MAX : beats_q + 3'd1;
    end
  end

  // FORMAT CHECK
  wire op_bad = (close_op_q < CM_DRBG_OP_INST) || (close_op_q > CM_DRBG_OP_UNINST);
  wire inst_bad = !SELFTEST && (close_inst_q > LAST_INST);
  wire beats_bad = close_beats_q != (close_str_q ? BEATS_STR : 3'd1);
  wire count_bad = (close_op_q == CM_DRBG_OP_GEN) &&
      ((close_count_q == {CM_DRBG_COUNT_W{1'b0}}) || (close_count_q > MAX_COUNT));
  wire uninst_bad = (close_op_q == CM_DRBG_OP_UNINST) && close_str_q;

  assign close_valid = close_valid_q;
  assign close_op    = close_op_q;
  assign close_inst  = close_inst_q;
  assign close_tag   = close_tag_q;
  assign close_count = close_count_q;
  assign close_pr    = close_pr_q;
  assign close_str   = close_str_q;
  assign close_bad   = op_bad || inst_bad || beats_bad || count_bad || uninst_bad;

endmodule
