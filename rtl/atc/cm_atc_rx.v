// Translation completions and invalidate requests taken apart from the RX stream.
module cm_atc_rx (
    input wire clk,
    input wire rst_n,

    input wire         rx_valid,
    input wire         rx_ready,
    input wire         rx_sop,
    input wire         rx_eop,
    input wire [127:0] rx_data,
    input wire [  5:0] rx_func,

    // translation completion
    output reg         cpl_valid,
    output reg [  5:0] cpl_func,
    output reg [  9:0] cpl_tag,
    output reg [  7:0] cpl_hot,     // slot of the tag, one-hot
    output reg [  2:0] cpl_status,
    output reg         cpl_write,   // data present and W set
    output reg         cpl_untr,
    output reg [ 51:0] cpl_page,    // translated page, size bits included
    output reg [ 51:0] cpl_mask,    // page bits taken from the IOVA
    output reg [127:0] cpl_hdr,

    // invalidate request
    output reg        inv_valid,
    output reg [ 5:0] inv_func,
    output reg [ 4:0] inv_itag,
    output reg [15:0] inv_rid,
    output reg [51:0] inv_page,
    output reg [51:0] inv_mask
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PW = CM_PAGE_W;

  // Pages covered by a range with S set: the lowest clear bit of the page
  // number ends the size field, and it and the ones below it are offset bits.
  // Bit b is set when every page bit below b is set, built as a prefix AND
  // in six levels.
  function [PW-1:0] range_mask;
    input [PW-2:0] low;  // the top page bit never sits below another
    input size;
    reg [PW-1:0] ones;
    integer step;
    begin
      ones = {low, 1'b1};
      for (step = 1; step < PW; step = step * 2) begin
        ones = ones & ((ones << step) | ~({PW{1'b1}} << step));
      end
      range_mask = size ? ones : {PW{1'b0}};
    end
  endfunction

  // BEAT STATE
  wire beat = rx_valid && rx_ready;
  wire head_beat = beat && rx_sop;
  wire data_beat = beat && !rx_sop;

  reg first_data_q;
  reg [127:0] hdr_q;
  reg [5:0] func_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_data_q <= 1'b0;
      func_q       <= 6'd0;
    end else if (beat) begin
      first_data_q <= rx_sop;
      if (rx_sop) begin
        func_q <= rx_func;
      end
    end
  end

  always @(posedge clk) begin
    if (head_beat) begin
      hdr_q <= rx_data;
    end
  end

  // HEADER FIELDS
  wire [127:0] hdr = rx_sop ? rx_data : hdr_q;
  wire [2:0] fmt = hdr[CM_H_FMT_HI:CM_H_FMT_LO];
  wire [4:0] kind = hdr[CM_H_TYPE_HI:CM_H_TYPE_LO];
  wire [9:0] len = hdr[CM_H_LEN_HI:CM_H_LEN_LO];
  wire is_inv = (fmt == CM_FMT_4DW_D) && (kind == CM_TYPE_MSG_ID);
  wire has_data = fmt[1];
  wire two_dw = (len >= 10'd2) || (len == 10'd0);

  // DATA OF THE FIRST ENTRY
  wire [31:0] data_high = rx_data[31:0];
  wire [31:0] data_low = rx_data[63:32];
  wire [PW-1:0] data_page = {data_high, data_low[31:CM_XC_ADDR_LO]};
  wire data_size = data_low[CM_XC_S];

  // A header-only completion ends on its header beat, and everything else
  // is complete with its first data beat.
  wire cpl_now = (head_beat && rx_eop && !is_inv) || (data_beat && first_data_q && !is_inv);
  wire inv_now = data_beat && first_data_q && is_inv;

  // EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      inv_valid <= 1'b0;
    end else begin
      cpl_valid <= cpl_now;
      inv_valid <= inv_now;
    end
  end

  wire [5:0] func_now = rx_sop ? rx_func : func_q;
  wire data_now = data_beat && has_data && two_dw;

  always @(posedge clk) begin
    if (cpl_now) begin
      cpl_func   <= func_now;
      cpl_tag    <= {hdr[CM_H_T9], hdr[CM_H_T8], hdr[64+CM_H_TAG_HI:64+CM_H_TAG_LO]};
      cpl_hot    <= 8'd1 << hdr[64+CM_H_TAG_LO+:CM_ATC_SLOT_W];
      cpl_status <= hdr[32+CM_H_CST_HI:32+CM_H_CST_LO];
      cpl_write  <= data_now && data_low[CM_XC_W];
      cpl_untr   <= data_low[CM_XC_U];
      cpl_page   <= data_page;
      cpl_mask   <= range_mask(data_page[PW-2:0], data_size);
      cpl_hdr    <= hdr;
    end
    if (inv_now) begin
      inv_func <= func_q;
      inv_itag <= hdr_q[32+CM_INV_ITAG_LO+:CM_INV_ITAG_W];
      inv_rid  <= hdr_q[32+CM_H_RID_HI:32+CM_H_RID_LO];
      inv_page <= data_page;
      inv_mask <= range_mask(data_page[PW-2:0], data_size);
    end
  end

endmodule
