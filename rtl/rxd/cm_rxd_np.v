// Non-posted queues: held-read requests, register-read and error completions, and rx_np_ok.
module cm_rxd_np (
    input wire clk,
    input wire rst_n,

    // ACCOUNTING AND RESULTS
    input  wire        np_start,
    input  wire        res_cpl_valid,
    input  wire        res_hrt_valid,
    input  wire [61:0] res_info,
    input  wire [ 2:0] res_status,
    input  wire [63:0] res_data,
    input  wire [11:0] res_time,
    input  wire        rxd_run,
    output reg         rx_np_ok,

    // HELD-READ TRACKER
    output wire        rxd_hrt_valid,
    input  wire        hrt_rxd_ready,
    output wire [ 5:0] rxd_hrt_func,
    output wire [15:0] rxd_hrt_rid,
    output wire [ 9:0] rxd_hrt_tag,
    output wire [ 2:0] rxd_hrt_tc,
    output wire [ 2:0] rxd_hrt_attr,
    output wire [ 4:0] rxd_hrt_len,
    output wire [ 6:0] rxd_hrt_la,
    output wire [11:0] rxd_hrt_bc,
    output wire [11:0] rxd_hrt_arrival,

    // TX ARBITER
    output wire         rxd_txa_valid,
    input  wire         txa_rxd_ready,
    output wire         rxd_txa_sop,
    output wire         rxd_txa_eop,
    output wire [127:0] rxd_txa_data
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 8;
  localparam AW = 3;
  localparam CNT_W = 4;

  // Two non-posted TLPs may already be committed when rx_np_ok falls.
  localparam [CNT_W-1:0] NP_OK_MAX = DEPTH - 3;
  localparam HRT_W = 74;
  localparam CPL_W = 129;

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
  assign rxd_hrt_func    = hrt_head[61:56];
  assign rxd_hrt_rid     = hrt_head[55:40];
  assign rxd_hrt_tag     = hrt_head[39:30];
  assign rxd_hrt_tc      = hrt_head[29:27];
  assign rxd_hrt_attr    = hrt_head[26:24];
  assign rxd_hrt_la      = hrt_head[23:17];
  assign rxd_hrt_bc      = hrt_head[16:5];
  assign rxd_hrt_len     = hrt_head[4:0];
  assign rxd_hrt_arrival = hrt_head[73:62];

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
      .push_data({res_data, res_status, res_info}),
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
  wire [  4:0] cpl_len = cpl_head[4:0];
  wire [127:0] cpl_desc;

  assign cpl_desc[CM_CD_FUNC_LO+:6]    = cpl_head[61:56];
  assign cpl_desc[CM_CD_RID_LO+:16]    = cpl_head[55:40];
  assign cpl_desc[CM_CD_TAG_LO+:10]    = cpl_head[39:30];
  assign cpl_desc[CM_CD_TC_LO+:3]      = cpl_head[29:27];
  assign cpl_desc[CM_CD_ATTR_LO+:3]    = cpl_head[26:24];
  assign cpl_desc[CM_CD_STATUS_LO+:3]  = cpl_head[64:62];
  assign cpl_desc[CM_CD_LA_LO+:7]      = cpl_head[23:17];
  assign cpl_desc[CM_CD_BC_LO+:12]     = cpl_head[16:5];
  assign cpl_desc[CM_CD_LEN_LO+:5]     = cpl_len;
  assign cpl_desc[CM_CD_EXPIRED]       = 1'b0;
  assign cpl_desc[127:CM_CD_EXPIRED+1] = {(127 - CM_CD_EXPIRED) {1'b0}};

  assign rxd_txa_valid                 = !cpl_empty;
  assign rxd_txa_sop                   = !cpl_beat_q;
  assign rxd_txa_eop                   = cpl_beat_q || (cpl_len == 5'd0);
  assign rxd_txa_data                  = cpl_beat_q ? {64'b0, cpl_head[128:65]} : cpl_desc;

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
