// Expired-read lane: completions of reads that expired on an empty pool, straight to the TX arbiter.
`include "cm_widths.vh"

module cm_hrt_exp (
    input wire clk,
    input wire rst_n,

    // PICKED ENTRIES
    input  wire                  push,
    input  wire [`CM_FUNC_W-1:0] push_func,
    input  wire [  `CM_RR_W-1:0] push_meta,
    input  wire                  push_reset,
    output wire                  full,

    // HEALTH
    input wire [`CM_NSRC*`CM_SRC_ST_W-1:0] sfe_src_state,
    input wire                             cnd_kat_ok,

    // TX ARBITER
    output wire                  hrt_txa_exp_valid,
    input  wire                  txa_hrt_exp_ready,
    output wire                  hrt_txa_exp_sop,
    output wire                  hrt_txa_exp_eop,
    output wire [`CM_BEAT_W-1:0] hrt_txa_exp_data,

    // COMPLETION SENT
    output wire                  done_valid,
    output wire [`CM_FUNC_W-1:0] done_func
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files hold more fields than one module uses.
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cm_cpl.vh"

  localparam ENTRY_W = CM_FUNC_W + CM_RR_W + 1;  // {func, read record, reset}

  // PICK STAGE
  wire               lane_empty;
  wire [ENTRY_W-1:0] lane_head;
  wire               lane_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // Fill count not needed.
  cm_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .AW   (1)
  ) u_lane_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data({push_func, push_meta, push_reset}),
      .pop      (lane_pop),
      .pop_data (lane_head),
      .full     (full),
      .empty    (lane_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [CM_FUNC_W-1:0] head_func = lane_head[ENTRY_W-1-:CM_FUNC_W];
  wire [CM_RID_W-1:0] head_rid = lane_head[1+CM_RR_RID_LO+:CM_RID_W];
  wire [CM_TAG_W-1:0] head_tag = lane_head[1+CM_RR_TAG_LO+:CM_TAG_W];
  wire [CM_TC_W-1:0] head_tc = lane_head[1+CM_RR_TC_LO+:CM_TC_W];
  wire [CM_ATTR_W-1:0] head_attr = lane_head[1+CM_RR_ATTR_LO+:CM_ATTR_W];
  wire [CM_LA_W-1:0] head_la = lane_head[1+CM_RR_LA_LO+:CM_LA_W];
  wire [CM_BC_W-1:0] head_bc = lane_head[1+CM_RR_BC_LO+:CM_BC_W];
  wire [CM_RD_LEN_W-1:0] head_len = lane_head[1+CM_RR_LEN_LO+:CM_RD_LEN_W];
  wire head_reset = lane_head[0];

  // DESCRIPTOR AND PAYLOAD HEADER
  wire [CM_BEAT_W-1:0] desc = cm_cpl_desc(
      head_func, head_rid, head_tag, head_tc, head_attr, CM_CPL_SC, head_la, head_bc, head_len, 1'b1
  );
  wire [CM_DW_W-1:0] payload_hdr = cm_cpl_payload_hdr(
      8'd0, sfe_src_state, 1'b0, 1'b1, head_reset, cnd_kat_ok
  );

  // OUTPUT BEATS
  // Beat 0 is the descriptor and beat 1 carries the payload header. The rest
  // of the payload is zero fill.
  reg [2:0] beat_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat count bits of the rounded length are used.
  wire [5:0] len_round = {1'b0, head_len} + 6'd3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] last_beat = len_round[4:2];

  reg out_valid_q;
  reg out_sop_q;
  reg out_eop_q;
  reg [CM_BEAT_W-1:0] out_data_q;
  reg [CM_FUNC_W-1:0] out_func_q;

  wire out_load = ~lane_empty & (~out_valid_q | txa_hrt_exp_ready);
  wire load_last = (beat_q == last_beat);

  assign lane_pop = out_load & load_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= 3'd0;
      out_valid_q <= 1'b0;
      out_sop_q   <= 1'b0;
      out_eop_q   <= 1'b0;
      out_data_q  <= {CM_BEAT_W{1'b0}};
      out_func_q  <= {CM_FUNC_W{1'b0}};
    end else if (out_load) begin
      case (beat_q)
        3'd0: out_data_q <= desc;
        3'd1: out_data_q <= {{(CM_BEAT_W - CM_DW_W) {1'b0}}, payload_hdr};
        default: out_data_q <= {CM_BEAT_W{1'b0}};
      endcase
      beat_q      <= load_last ? 3'd0 : beat_q + 3'd1;
      out_valid_q <= 1'b1;
      out_sop_q   <= (beat_q == 3'd0);
      out_eop_q   <= load_last;
      out_func_q  <= head_func;
    end else if (txa_hrt_exp_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign hrt_txa_exp_valid = out_valid_q;
  assign hrt_txa_exp_sop   = out_sop_q;
  assign hrt_txa_exp_eop   = out_eop_q;
  assign hrt_txa_exp_data  = out_data_q;

  assign done_valid        = out_valid_q & txa_hrt_exp_ready & out_eop_q;
  assign done_func         = out_func_q;

endmodule
