// Non-posted queues: held-read requests, register-read and error completions, and rx_np_ok.
`include "cm_widths.vh"

module cm_rxd_np (
    input wire clk,
    input wire rst_n,

    // ACCOUNTING AND RESULTS
    input  wire                     np_start,
    input  wire                     res_cpl_valid,
    input  wire                     res_hrt_valid,
    input  wire [     `CM_RI_W-1:0] res_info,
    input  wire [              2:0] res_status,
    input  wire [`CM_RB_DATA_W-1:0] res_data,
    input  wire [   `CM_TIME_W-1:0] res_time,
    input  wire                     res_flr,
    input  wire                     rxd_run,
    output reg                      rx_np_ok,

    // HELD-READ TRACKER
    output wire                    rxd_hrt_valid,
    input  wire                    hrt_rxd_ready,
    output wire [  `CM_FUNC_W-1:0] rxd_hrt_func,
    output wire [   `CM_RID_W-1:0] rxd_hrt_rid,
    output wire [   `CM_TAG_W-1:0] rxd_hrt_tag,
    output wire [    `CM_TC_W-1:0] rxd_hrt_tc,
    output wire [  `CM_ATTR_W-1:0] rxd_hrt_attr,
    output wire [`CM_RD_LEN_W-1:0] rxd_hrt_len,
    output wire [    `CM_LA_W-1:0] rxd_hrt_la,
    output wire [    `CM_BC_W-1:0] rxd_hrt_bc,
    output wire [  `CM_TIME_W-1:0] rxd_hrt_arrival,

    // TX ARBITER
    output wire                  rxd_txa_valid,
    input  wire                  txa_rxd_ready,
    output wire                  rxd_txa_sop,
    output wire                  rxd_txa_eop,
    output wire [`CM_BEAT_W-1:0] rxd_txa_data
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "cm_cpl.vh"

  localparam DEPTH = 8;
  localparam AW = 3;
  localparam CNT_W = 4;

  // Two non-posted TLPs may already be committed when rx_np_ok falls.
  localparam [CNT_W-1:0] NP_OK_MAX = DEPTH - 3;
  localparam HRT_W = CM_TIME_W + CM_RI_W;  // {arrival, read info}
  localparam CPL_STATUS_LO = CM_RI_W;  // {flr, data, status, read info}
  localparam CPL_DATA_LO = CPL_STATUS_LO + CM_CST_W;
  localparam CPL_FLR = CPL_DATA_LO + CM_RB_DATA_W;
  localparam CPL_W = CPL_FLR + 1;

  // HELD-READ QUEUE
  wire [HRT_W-1:0] hrt_head;
  wire             hrt_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full and count are read by the bound checker only.
  wire             hrt_full;
  wire [     AW:0] hrt_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             hrt_pop = rxd_hrt_valid && hrt_rxd_ready;

  cm_fifo #(
      .WIDTH(HRT_W),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_hrt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_hrt_valid),
      .push_data({res_time, res_info}),
      .pop      (hrt_pop),
      .pop_data (hrt_head),
      .full     (hrt_full),
      .empty    (hrt_empty),
      .count    (hrt_count)
  );

  assign rxd_hrt_valid   = !hrt_empty;
  assign rxd_hrt_func    = hrt_head[CM_RI_FUNC_LO+:CM_FUNC_W];
  assign rxd_hrt_rid     = hrt_head[CM_RR_RID_LO+:CM_RID_W];
  assign rxd_hrt_tag     = hrt_head[CM_RR_TAG_LO+:CM_TAG_W];
  assign rxd_hrt_tc      = hrt_head[CM_RR_TC_LO+:CM_TC_W];
  assign rxd_hrt_attr    = hrt_head[CM_RR_ATTR_LO+:CM_ATTR_W];
  assign rxd_hrt_la      = hrt_head[CM_RR_LA_LO+:CM_LA_W];
  assign rxd_hrt_bc      = hrt_head[CM_RR_BC_LO+:CM_BC_W];
  assign rxd_hrt_len     = hrt_head[CM_RR_LEN_LO+:CM_RD_LEN_W];
  assign rxd_hrt_arrival = hrt_head[CM_RI_W+:CM_TIME_W];

  // COMPLETION QUEUE
  wire [CPL_W-1:0] cpl_head;
  wire             cpl_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full and count are read by the bound checker only.
  wire             cpl_full;
  wire [     AW:0] cpl_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg              cpl_beat_q;  // payload beat next
  wire             cpl_pop = rxd_txa_valid && txa_rxd_ready && rxd_txa_eop;

  cm_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(DEPTH),
      .AW   (AW)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_cpl_valid),
      .push_data({res_flr, res_data, res_status, res_info}),
      .pop      (cpl_pop),
      .pop_data (cpl_head),
      .full     (cpl_full),
      .empty    (cpl_empty),
      .count    (cpl_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_beat_q <= 1'b0;
    end else if (rxd_txa_valid && txa_rxd_ready) begin
      cpl_beat_q <= !rxd_txa_eop;
    end
  end

  // DESCRIPTOR BEAT
  wire [CM_RD_LEN_W-1:0] cpl_len = cpl_head[CM_RR_LEN_LO+:CM_RD_LEN_W];

  reg  [  CM_BEAT_W-1:0] cpl_desc;

  // The FLR flag lets the arbiter leave the completion out of the function's
  // pending TLPs, so a request that arrives during an FLR never holds it.
  always @(*) begin
    cpl_desc = cm_cpl_desc(
      cpl_head[CM_RI_FUNC_LO+:CM_FUNC_W],
      cpl_head[CM_RR_RID_LO+:CM_RID_W],
      cpl_head[CM_RR_TAG_LO+:CM_TAG_W],
      cpl_head[CM_RR_TC_LO+:CM_TC_W],
      cpl_head[CM_RR_ATTR_LO+:CM_ATTR_W],
      cpl_head[CPL_STATUS_LO+:CM_CST_W],
      cpl_head[CM_RR_LA_LO+:CM_LA_W],
      cpl_head[CM_RR_BC_LO+:CM_BC_W],
      cpl_len,
      1'b0
    );
    cpl_desc[CM_CD_FLR] = cpl_head[CPL_FLR];
  end

  wire [CM_BEAT_W-1:0] cpl_payload = {
    {(CM_BEAT_W - CM_RB_DATA_W) {1'b0}}, cpl_head[CPL_DATA_LO+:CM_RB_DATA_W]
  };

  assign rxd_txa_valid = !cpl_empty;
  assign rxd_txa_sop   = !cpl_beat_q;
  assign rxd_txa_eop   = cpl_beat_q || (cpl_len == {CM_RD_LEN_W{1'b0}});
  assign rxd_txa_data  = cpl_beat_q ? cpl_payload : cpl_desc;

  // RX_NP_OK
  reg  [CNT_W-1:0] np_total_q;  // accepted and not yet handed on
  wire [CNT_W-1:0] np_total_next = np_total_q + np_start - hrt_pop - cpl_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_total_q <= {CNT_W{1'b0}};
      rx_np_ok   <= 1'b0;
    end else begin
      np_total_q <= np_total_next;
      rx_np_ok   <= rxd_run && (np_total_next <= NP_OK_MAX);
    end
  end

endmodule
