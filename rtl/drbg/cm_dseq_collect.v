// Pipeline output: responses, raw self-test results, state writes and the phase that follows each pass.
`include "cm_drbg_widths.vh"

module cm_dseq_collect (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // PIPELINE OUTPUT
    input wire                         out_valid,
    input wire [ `CM_DRBG_BLOCK_W-1:0] out_block,
    input wire [  `CM_DRBG_INST_W-1:0] out_instance,
    input wire                         out_lane,
    input wire [  `CM_DSEQ_ITEM_W-1:0] out_item,
    input wire [                  1:0] out_index,
    input wire                         out_last,
    input wire [   `CM_DRBG_TAG_W-1:0] out_tag,
    input wire [`CM_DRBG_STATUS_W-1:0] out_status,
    input wire [  `CM_DSEQ_KIND_W-1:0] out_kind,
    input wire [ `CM_DRBG_BLOCK_W-1:0] out_data,

    // TABLES
    input  wire [  `CM_DRBG_NINST-1:0] zero_pend,
    output wire                        zero_valid,
    output wire [ `CM_DRBG_INST_W-1:0] zero_instance,
    output reg                         col_valid,
    output reg  [ `CM_DRBG_INST_W-1:0] col_instance,
    output reg  [`CM_DSEQ_PHASE_W-1:0] col_phase,
    output reg  [ `CM_DSEQ_KIND_W-1:0] col_kind,
    output reg                         col_ready,
    output reg                         col_str_clear,
    output reg                         col_count_one,
    output reg                         col_count_inc,

    // STATE STORE
    output wire                        dseq_dstate_wr_valid,
    output wire [ `CM_DRBG_INST_W-1:0] dseq_dstate_wr_row,
    output wire [  `CM_DRBG_KEY_W-1:0] dseq_dstate_wr_key,
    output wire [`CM_DRBG_BLOCK_W-1:0] dseq_dstate_wr_v,

    // RESPONSES
    output wire                         dseq_drsp_valid,
    output reg  [ `CM_DRBG_BLOCK_W-1:0] dseq_drsp_data,
    output reg  [  `CM_DRBG_INST_W-1:0] dseq_drsp_instance,
    output reg  [   `CM_DRBG_TAG_W-1:0] dseq_drsp_tag,
    output reg                          dseq_drsp_last,
    output reg  [`CM_DRBG_STATUS_W-1:0] dseq_drsp_status,
    output reg                          dseq_drsp_block,
    output wire                         credit_back,

    // COMMAND END
    output wire                       dseq_dcmd_done_valid,
    output reg  [`CM_DRBG_INST_W-1:0] dseq_dcmd_done_instance,

    // RAW SELF-TEST RESULTS
    output reg                        dseq_dkat_valid,
    output reg [`CM_DRBG_BLOCK_W-1:0] dseq_dkat_block,

    output wire busy
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;
  localparam BW = CM_DRBG_BLOCK_W;

  wire [N-1:0] flr = {1'b0, flr_req};

  // CURRENT ITEM
  // Items of an instance in FLR are dropped. Its FLR ends only when none of
  // its items is left in the pipeline, so nothing issued before an FLR gets
  // through after it. Raw blocks belong to no command.
  wire raw = out_item == CM_DSEQ_IT_RAW;
  wire live = out_valid && (raw || !flr[out_instance]);
  wire item = out_valid && (out_item == CM_DSEQ_IT_OUT || out_item == CM_DSEQ_IT_STATUS);
  wire update = live && out_item == CM_DSEQ_IT_UPD;
  wire status = live && out_item == CM_DSEQ_IT_STATUS;
  wire update_end = update && out_index == 2'd2;
  wire [BW-1:0] xored = out_block ^ out_data;

  // RESPONSES
  reg item_q;
  reg item_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q             <= 1'b0;
      item_live_q        <= 1'b0;
      dseq_drsp_instance <= {CM_DRBG_INST_W{1'b0}};
      dseq_dkat_valid    <= 1'b0;
    end else begin
      item_q          <= item;
      item_live_q     <= live;
      dseq_dkat_valid <= live && raw;
      if (item) begin
        dseq_drsp_instance <= out_instance;
      end
    end
  end

  always @(posedge clk) begin
    if (item) begin
      dseq_drsp_data   <= out_item == CM_DSEQ_IT_STATUS ? {BW{1'b0}} : out_block;
      dseq_drsp_tag    <= out_tag;
      dseq_drsp_last   <= out_last;
      dseq_drsp_status <= out_status;
      dseq_drsp_block  <= out_item != CM_DSEQ_IT_STATUS;
    end
    if (raw) begin
      dseq_dkat_block <= out_block;
    end
  end

  // An item whose FLR starts as it leaves is dropped here too, and every
  // dropped item gives its credit back.
  assign dseq_drsp_valid = item_q && item_live_q && !flr[dseq_drsp_instance];
  assign credit_back     = item_q && !dseq_drsp_valid;

  // KEY ASSEMBLY
  // The lanes interleave, so each keeps the first two blocks of its pass.
  reg [BW-1:0] key_u_hi_q;
  reg [BW-1:0] key_u_lo_q;
  reg [BW-1:0] key_o_hi_q;
  reg [BW-1:0] key_o_lo_q;

  always @(posedge clk) begin
    if (update && out_index == 2'd0 && !out_lane) begin
      key_u_hi_q <= xored;
    end
    if (update && out_index == 2'd1 && !out_lane) begin
      key_u_lo_q <= xored;
    end
    if (update && out_index == 2'd0 && out_lane) begin
      key_o_hi_q <= xored;
    end
    if (update && out_index == 2'd1 && out_lane) begin
      key_o_lo_q <= xored;
    end
  end

  // STATE WRITE
  // Zero writes take the port in cycles without a pass ending. The key is
  // read from the lane registers in the write cycle, before the next pass of
  // the lane can change them.
  reg [N-1:0] zero_first;
  reg [CM_DRBG_INST_W-1:0] zero_index;
  integer i;

  always @(*) begin
    zero_first = zero_pend & ~(zero_pend - 1'b1);
    zero_index = {CM_DRBG_INST_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (zero_first[i]) begin
        zero_index = zero_index | i[CM_DRBG_INST_W-1:0];
      end
    end
  end

  assign zero_valid    = !update_end && (|zero_pend);
  assign zero_instance = zero_index;

  reg                      wr_q;
  reg                      wr_zero_q;
  reg                      wr_lane_q;
  reg [CM_DRBG_INST_W-1:0] wr_row_q;
  reg [            BW-1:0] wr_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q      <= 1'b0;
      wr_zero_q <= 1'b0;
      wr_lane_q <= 1'b0;
      wr_row_q  <= {CM_DRBG_INST_W{1'b0}};
    end else begin
      wr_q <= update_end || zero_valid;
      if (update_end) begin
        wr_zero_q <= 1'b0;
        wr_lane_q <= out_lane;
        wr_row_q  <= out_instance;
      end else if (zero_valid) begin
        wr_zero_q <= 1'b1;
        wr_row_q  <= zero_index;
      end
    end
  end

  always @(posedge clk) begin
    if (update_end) begin
      wr_v_q <= xored;
    end
  end

  wire [CM_DRBG_KEY_W-1:0] wr_key = wr_lane_q ? {key_o_hi_q, key_o_lo_q} : {key_u_hi_q, key_u_lo_q};

  assign dseq_dstate_wr_valid = wr_q;
  assign dseq_dstate_wr_row   = wr_row_q;
  assign dseq_dstate_wr_key   = wr_zero_q ? {CM_DRBG_KEY_W{1'b0}} : wr_key;
  assign dseq_dstate_wr_v     = wr_zero_q ? {BW{1'b0}} : wr_v_q;

  // NEXT PHASE
  // After instantiate or reseed the OK status item waits for lane O. A
  // generate goes on to its output pass after a reseed or a pre-pass, and
  // ends with the Update that follows its output blocks.
  reg done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid               <= 1'b0;
      col_instance            <= {CM_DRBG_INST_W{1'b0}};
      col_phase               <= CM_DSEQ_PH_IDLE;
      col_kind                <= CM_DSEQ_PK_STATUS;
      col_ready               <= 1'b0;
      col_str_clear           <= 1'b0;
      col_count_one           <= 1'b0;
      col_count_inc           <= 1'b0;
      done_q                  <= 1'b0;
      dseq_dcmd_done_instance <= {CM_DRBG_INST_W{1'b0}};
    end else begin
      col_valid <= update_end || status;
      done_q    <= status || (update_end && out_kind == CM_DSEQ_PK_GEN);
      if (update_end || status) begin
        col_instance            <= out_instance;
        dseq_dcmd_done_instance <= out_instance;
        col_phase               <= CM_DSEQ_PH_WAIT;
        col_kind                <= CM_DSEQ_PK_STATUS;
        col_ready               <= 1'b0;
        col_str_clear           <= 1'b0;
        col_count_one           <= 1'b0;
        col_count_inc           <= 1'b0;
        if (status) begin
          col_phase <= CM_DSEQ_PH_IDLE;
        end else begin
          case (out_kind)
            CM_DSEQ_PK_INST: begin
              col_ready     <= 1'b1;
              col_count_one <= 1'b1;
            end
            CM_DSEQ_PK_RESEED: begin
              col_count_one <= 1'b1;
            end
            CM_DSEQ_PK_GRESEED: begin
              col_kind      <= CM_DSEQ_PK_GEN;
              col_str_clear <= 1'b1;
              col_count_one <= 1'b1;
            end
            CM_DSEQ_PK_PRE: begin
              col_kind <= CM_DSEQ_PK_GEN;
            end
            default: begin
              col_phase     <= CM_DSEQ_PH_IDLE;
              col_count_inc <= 1'b1;
            end
          endcase
        end
      end
    end
  end

  assign dseq_dcmd_done_valid = done_q && !flr[dseq_dcmd_done_instance];

  assign busy = item_q || col_valid || wr_q;

endmodule
