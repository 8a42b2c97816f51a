// RX beat acceptance, one record per TLP, and translation TLPs into their queue.
`include "cm_widths.vh"

module cm_rxd_parse (
    input wire clk,
    input wire rst_n,

    // RX PORT
    input  wire                  rx_valid,
    output wire                  rx_ready,
    input  wire                  ctl_ready,
    output wire                  rxd_run,
    input  wire                  rx_sop,
    input  wire                  rx_eop,
    input  wire [`CM_BEAT_W-1:0] rx_data,
    input  wire [`CM_FUNC_W-1:0] rx_func,

    // FUNCTION STATE
    input  wire [ `CM_NFUNC-1:0] ctl_func_ok,
    input  wire [ `CM_NFUNC-1:0] ctl_flr_busy,
    output wire [`CM_TIME_W-1:0] rxd_time,

    // NON-POSTED ACCOUNTING
    output wire rxd_np_start,

    // TRANSLATION QUEUE
    output wire                atcq_push,
    output wire [`CM_AQ_W-1:0] atcq_push_data,
    output wire                atcq_commit,
    output wire                atcq_rewind,
    input  wire                atcq_full,

    // RECORD TO THE CHECK STAGE
    output reg                      rec_valid_q,
    input  wire                     rec_take,
    output reg  [   `CM_BEAT_W-1:0] rec_hdr_q,
    output reg  [   `CM_FUNC_W-1:0] rec_func_q,
    output reg  [`CM_RB_DATA_W-1:0] rec_data_q,
    output reg                      rec_beats_ok_q,
    output reg                      rec_func_ok_q,
    output reg                      rec_flr_q,
    output reg                      rec_atc_long_q,
    output reg                      rec_prefixed_q,
    output reg  [             11:0] rec_time_q
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 9;
  localparam ATC_MAX_DW = 10'd32;

  // RUN FLAG
  // RX opens once function control has built the requester-ID table after
  // reset, so that the first completion already carries the right ID.
  reg rxd_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_run_q <= 1'b0;
    end else if (ctl_ready) begin
      rxd_run_q <= 1'b1;
    end
  end

  assign rxd_run = rxd_run_q;

  // FREE-RUNNING TIME
  reg [CM_TIME_W-1:0] rxd_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_time_q <= {CM_TIME_W{1'b0}};
    end else begin
      rxd_time_q <= rxd_time_q + 1'b1;
    end
  end

  assign rxd_time = rxd_time_q;

  // HANDSHAKE
  wire rec_stall = rec_valid_q && !rec_take;
  wire beat = rx_valid && rx_ready;
  wire beat_sop = beat && rx_sop;
  wire beat_eop = beat && rx_eop;

  assign rx_ready = rxd_run_q && !rec_stall && !atcq_full;

  // HEADER DECODE
  wire [2:0] now_fmt = rx_data[CM_H_FMT_HI:CM_H_FMT_LO];
  wire [4:0] now_type = rx_data[CM_H_TYPE_HI:CM_H_TYPE_LO];
  wire [9:0] now_len = rx_data[CM_H_LEN_HI:CM_H_LEN_LO];
  wire [7:0] now_code = rx_data[32+CM_H_MSG_HI:32+CM_H_MSG_LO];
  wire now_prefix = now_fmt[2];
  wire now_data = now_fmt[1];

  wire now_cpl = !now_prefix && !now_fmt[0] && (now_type == CM_TYPE_CPL);
  wire now_inv = (now_fmt == CM_FMT_4DW_D) && (now_type == CM_TYPE_MSG_ID)
      && (now_code == CM_MSG_INV_REQ);
  wire now_atc = now_cpl || now_inv;

  wire now_np = !now_prefix && (((now_type == CM_TYPE_MEM) && !now_data)
      || ((now_type == CM_TYPE_MEM_LK) && !now_data)
      || (now_type == CM_TYPE_IO)
      || (now_type == CM_TYPE_CFG0)
      || (now_type == CM_TYPE_CFG1)
      || (now_type == 5'b01100)
      || (now_type == 5'b01101)
      || (now_type == 5'b01110));

  // Length 0 stands for 1,024 DW, which is 256 beats.
  wire [CNT_W-1:0] now_len_beats = {1'b0, now_len[9:2]} + {8'b0, |now_len[1:0]};
  wire [CNT_W-1:0] now_beats = !now_data ? {CNT_W{1'b0}}
      : (now_len == 10'd0) ? 9'd256 : now_len_beats;
  wire now_atc_long = now_data && ((now_len == 10'd0) || (now_len > ATC_MAX_DW));

  // PREFIX BEAT
  // A prefix beat opens the TLP and its header follows in the next beat. A
  // lone prefix beat (rx_eop set) is taken as a header, so it ends malformed.
  reg pfx_next_q;  // header beat next
  reg prefixed_q;
  wire now_pfx = (now_fmt == CM_FMT_PREFIX) && !rx_eop;
  wire now_head = rx_sop ? !now_pfx : pfx_next_q;
  wire now_prefixed = rx_sop ? now_pfx : (pfx_next_q || prefixed_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfx_next_q <= 1'b0;
      prefixed_q <= 1'b0;
    end else if (beat) begin
      pfx_next_q <= rx_sop && now_pfx;
      prefixed_q <= now_prefixed;
    end
  end

  // now_np is never set on a prefix beat, so the count skips the prefix decode
  // and its wide fan-out, which sit on the rx_np_ok path.
  assign rxd_np_start = beat && now_np && (rx_sop || pfx_next_q);

  // TLP STATE
  reg  [CM_BEAT_W-1:0] hdr_q;
  reg  [CM_FUNC_W-1:0] func_q;
  reg  [CM_TIME_W-1:0] time_q;
  reg  [         63:0] data_q;
  reg  [    CNT_W-1:0] beats_q;  // data beats expected
  reg  [    CNT_W-1:0] count_q;  // data beats seen, saturating
  reg                  atc_q;
  reg                  atc_long_q;

  wire [    CNT_W-1:0] count_next = (count_q == {CNT_W{1'b1}}) ? count_q : count_q + 1'b1;

  // The function is kept from the first beat, which keeps the prefix decode
  // off the function check path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_q <= 6'b0;
    end else if (beat_sop) begin
      func_q <= rx_func;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q      <= 128'b0;
      time_q     <= {CM_TIME_W{1'b0}};
      data_q     <= 64'b0;
      beats_q    <= {CNT_W{1'b0}};
      count_q    <= {CNT_W{1'b0}};
      atc_q      <= 1'b0;
      atc_long_q <= 1'b0;
    end else if (beat && now_head) begin
      hdr_q      <= rx_data;
      time_q     <= rxd_time_q;
      beats_q    <= now_beats;
      count_q    <= {CNT_W{1'b0}};
      atc_q      <= now_atc;
      atc_long_q <= now_atc_long;
    end else if (beat) begin
      count_q <= count_next;
      if (count_q == {CNT_W{1'b0}}) begin
        data_q <= rx_data[63:0];
      end
    end
  end

  // END OF TLP
  wire [CM_BEAT_W-1:0] end_hdr = now_head ? rx_data : hdr_q;
  wire [CM_FUNC_W-1:0] end_func = rx_sop ? rx_func : func_q;
  wire end_beats_ok = now_head ? (now_beats == {CNT_W{1'b0}}) : (count_next == beats_q);
  wire end_func_ok = (end_func < CM_NFUNC) && ctl_func_ok[end_func];
  wire end_flr = (end_func < CM_NFUNC) && ctl_flr_busy[end_func];
  wire end_atc = now_head ? now_atc : atc_q;
  wire end_atc_long = now_head ? now_atc_long : atc_long_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q    <= 1'b0;
      rec_hdr_q      <= 128'b0;
      rec_func_q     <= 6'b0;
      rec_data_q     <= 64'b0;
      rec_beats_ok_q <= 1'b0;
      rec_func_ok_q  <= 1'b0;
      rec_flr_q      <= 1'b0;
      rec_atc_long_q <= 1'b0;
      rec_prefixed_q <= 1'b0;
      rec_time_q     <= {CM_TIME_W{1'b0}};
    end else if (beat_eop) begin
      rec_valid_q    <= 1'b1;
      rec_hdr_q      <= end_hdr;
      rec_func_q     <= end_func;
      rec_data_q     <= (!now_head && (count_q == {CNT_W{1'b0}})) ? rx_data[63:0] : data_q;
      rec_beats_ok_q <= end_beats_ok;
      rec_func_ok_q  <= end_func_ok;
      rec_flr_q      <= end_flr;
      rec_atc_long_q <= end_atc && end_atc_long;
      rec_prefixed_q <= now_prefixed;
      rec_time_q     <= now_head ? rxd_time_q : time_q;
    end else if (rec_take) begin
      rec_valid_q <= 1'b0;
    end
  end

  // TRANSLATION QUEUE
  // Beats are written as they arrive and the TLP is committed or rewound on its
  // last beat, so the cache never sees a TLP that is dropped here. Prefixed
  // TLPs never enter. A TLP that can enter has its header on the rx_sop beat,
  // so rx_sop alone selects here and the prefix decode stays off the pointers.
  wire [31:0] atc_dw0 = rx_sop ? rx_data[31:0] : hdr_q[31:0];
  wire in_atc = rx_sop ? now_atc : (atc_q && !prefixed_q && !pfx_next_q);
  wire atc_fits = rx_sop ? !now_atc_long : !atc_long_q;
  wire atc_beats_ok = rx_sop ? (now_beats == {CNT_W{1'b0}}) : (count_next == beats_q);
  wire atc_ep = atc_dw0[CM_H_EP];
  wire atc_inv = atc_dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] == CM_TYPE_MSG_ID;
  wire atc_ok = atc_beats_ok && !atc_ep && (!atc_inv || end_func_ok);

  assign atcq_push      = beat && in_atc && atc_fits;
  assign atcq_push_data = {rx_sop, rx_eop, end_func, rx_data};
  assign atcq_commit    = beat_eop && in_atc && atc_fits && atc_ok;
  assign atcq_rewind    = beat_eop && in_atc && atc_fits && !atc_ok;

endmodule
