// Translation cache: 64 translations, ATS requests, invalidation.
module cm_atc (
    input wire clk,
    input wire rst_n,

    // REGISTER BUS
    input  wire        rb_valid,
    input  wire        rb_write,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_be,
    input  wire [ 5:0] rb_func,
    input  wire [15:0] rb_addr,
    output reg         atc_rb_hit,
    output reg  [31:0] atc_rb_rdata,

    // SIDEBAND AND FUNCTION CONTROL
    input wire [32:0] ats_en,         // registered once at the top
    input wire [32:0] bus_master_en,
    input wire [32:0] ctl_flr_busy,

    // RX DECODE: TRANSLATION COMPLETIONS AND INVALIDATE REQUESTS
    input  wire         rxd_atc_valid,
    output wire         atc_rxd_ready,
    input  wire         rxd_atc_sop,
    input  wire         rxd_atc_eop,
    input  wire [127:0] rxd_atc_data,
    input  wire [  5:0] rxd_atc_func,

    // DMA RING ENGINE
    input  wire        dma_atc_lk_valid,
    output wire        atc_dma_lk_ready,
    input  wire [ 1:0] dma_atc_lk_kind,
    input  wire [ 5:0] dma_atc_lk_func,
    input  wire [51:0] dma_atc_lk_page,
    output wire        atc_dma_an_valid,
    output wire        atc_dma_an_hit,
    output wire        atc_dma_an_untr,
    output wire [51:0] atc_dma_an_addr,
    output wire [ 7:0] atc_dma_an_seq,
    output wire [32:0] atc_dma_fill,
    output wire [32:0] atc_dma_clear,
    output wire        atc_dma_stop_valid,
    output wire [ 5:0] atc_dma_stop_func,
    output wire [ 2:0] atc_dma_stop_cause,
    output wire [51:0] atc_dma_stop_page,
    input  wire [32:0] dma_atc_ring_on,
    input  wire [ 7:0] dma_atc_oldest,

    // TX ARBITER: TRANSLATION REQUESTS AND INVALIDATE COMPLETIONS
    output wire         atc_txa_req_valid,
    input  wire         txa_atc_req_ready,
    output wire         atc_txa_req_sop,
    output wire         atc_txa_req_eop,
    output wire [127:0] atc_txa_req_data,
    output wire         atc_txa_inv_valid,
    input  wire         txa_atc_inv_ready,
    output wire         atc_txa_inv_sop,
    output wire         atc_txa_inv_eop,
    output wire [127:0] atc_txa_inv_data,
    input  wire         txa_atc_req_done,
    input  wire         txa_atc_req_sent,
    input  wire [  5:0] txa_atc_req_func,
    input  wire [  9:0] txa_atc_req_tag,

    // FUNCTION CONTROL
    output wire         atc_ctl_err_valid,
    output wire [  5:0] atc_ctl_err_func,
    output wire [127:0] atc_ctl_err_hdr
);

  // The shared include files hold more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = CM_NFUNC;
  localparam PW = CM_PAGE_W;

  // FUNCTION EVENTS
  // ats_en arrives registered, and this second register only finds the fall.
  reg [NF-1:0] ats_q;
  reg [NF-1:0] flr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ats_q <= {NF{1'b0}};
      flr_q <= {NF{1'b0}};
    end else begin
      ats_q <= ats_en;
      flr_q <= ctl_flr_busy;
    end
  end

  wire [NF-1:0] ats_fall = ats_q & ~ats_en;
  wire [NF-1:0] flr_rise = ctl_flr_busy & ~flr_q;
  wire [NF-1:0] func_clr = ats_fall | ctl_flr_busy;

  // RX
  wire          cpl_valid;
  wire [   5:0] cpl_func;
  wire [   9:0] cpl_tag;
  wire [   7:0] cpl_hot;
  wire [   2:0] cpl_status;
  wire          cpl_write;
  wire          cpl_untr;
  wire [PW-1:0] cpl_page;
  wire [PW-1:0] cpl_mask;
  wire [ 127:0] cpl_hdr;
  wire          inv_valid;
  wire [   5:0] inv_func;
  wire [   4:0] inv_itag;
  wire [  15:0] inv_rid;
  wire [PW-1:0] inv_page;
  wire [PW-1:0] inv_mask;
  wire          rx_hold;

  assign atc_rxd_ready = !rx_hold;

  cm_atc_rx u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rxd_atc_valid),
      .rx_ready  (atc_rxd_ready),
      .rx_sop    (rxd_atc_sop),
      .rx_eop    (rxd_atc_eop),
      .rx_data   (rxd_atc_data),
      .rx_func   (rxd_atc_func),
      .cpl_valid (cpl_valid),
      .cpl_func  (cpl_func),
      .cpl_tag   (cpl_tag),
      .cpl_hot   (cpl_hot),
      .cpl_status(cpl_status),
      .cpl_write (cpl_write),
      .cpl_untr  (cpl_untr),
      .cpl_page  (cpl_page),
      .cpl_mask  (cpl_mask),
      .cpl_hdr   (cpl_hdr),
      .inv_valid (inv_valid),
      .inv_func  (inv_func),
      .inv_itag  (inv_itag),
      .inv_rid   (inv_rid),
      .inv_page  (inv_page),
      .inv_mask  (inv_mask)
  );

  // REGISTERS
  wire [19:0] timeout;
  wire        ev_req;
  wire        ev_fault;
  wire        ev_unexp;
  wire        ev_inval;
  wire        ev_sweep;
  wire        miss_valid;

  cm_atc_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rb_valid    (rb_valid),
      .rb_write    (rb_write),
      .rb_wdata    (rb_wdata),
      .rb_be       (rb_be),
      .rb_func     (rb_func),
      .rb_addr     (rb_addr),
      .atc_rb_hit  (atc_rb_hit),
      .atc_rb_rdata(atc_rb_rdata),
      .pf_flr      (ctl_flr_busy[0]),
      .ev_req      (ev_req),
      .ev_miss     (miss_valid),
      .ev_fault    (ev_fault),
      .ev_inval    (ev_inval),
      .ev_unexp    (ev_unexp),
      .ev_sweep    (ev_sweep),
      .timeout     (timeout)
  );

  // LOOKUP AND ENTRIES
  wire [          1:0] miss_kind;
  wire [          5:0] miss_func;
  wire [       PW-1:0] miss_page;
  wire                 inst_keep;
  wire [          5:0] inst_func;
  wire [       PW-1:0] inst_page;
  wire [       PW-1:0] inst_addr;
  wire                 inst_untr;
  wire                 inst_cur;
  wire                 inst_next;
  wire                 inst_fill;
  wire                 lk_room;
  wire                 clr_valid;
  wire [          5:0] clr_func;
  wire [       PW-1:0] clr_page;
  wire [       PW-1:0] clr_mask;
  wire [CM_WSEQ_W-1:0] seq_next;
  wire                 number_hold;
  wire                 look_ready;

  assign atc_dma_lk_ready = look_ready && !number_hold;

  cm_atc_look u_look (
      .clk       (clk),
      .rst_n     (rst_n),
      .ats_en    (ats_en),
      .ring_on   (dma_atc_ring_on),
      .lk_valid  (dma_atc_lk_valid && !number_hold),
      .lk_ready  (look_ready),
      .lk_room   (lk_room),
      .lk_kind   (dma_atc_lk_kind),
      .lk_func   (dma_atc_lk_func),
      .lk_page   (dma_atc_lk_page),
      .an_valid  (atc_dma_an_valid),
      .an_hit    (atc_dma_an_hit),
      .an_untr   (atc_dma_an_untr),
      .an_addr   (atc_dma_an_addr),
      .an_seq    (atc_dma_an_seq),
      .seq_next  (seq_next),
      .miss_valid(miss_valid),
      .miss_kind (miss_kind),
      .miss_func (miss_func),
      .miss_page (miss_page),
      .inst_keep (inst_keep),
      .inst_func (inst_func),
      .inst_page (inst_page),
      .inst_addr (inst_addr),
      .inst_untr (inst_untr),
      .inst_cur  (inst_cur),
      .inst_next (inst_next),
      .inst_fill (inst_fill),
      .clr_valid (clr_valid),
      .clr_func  (clr_func),
      .clr_page  (clr_page),
      .clr_mask  (clr_mask),
      .func_clr  (func_clr)
  );

  // REQUEST SLOTS
  wire req_dropped;

  assign atc_txa_req_sop = 1'b1;
  assign atc_txa_req_eop = 1'b1;

  cm_atc_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout      (timeout),
      .ats_en       (ats_en),
      .bus_master_en(bus_master_en),
      .flr_busy     (ctl_flr_busy),
      .cpl_valid    (cpl_valid),
      .cpl_func     (cpl_func),
      .cpl_tag      (cpl_tag),
      .cpl_hot      (cpl_hot),
      .cpl_status   (cpl_status),
      .cpl_write    (cpl_write),
      .cpl_untr     (cpl_untr),
      .cpl_page     (cpl_page),
      .cpl_mask     (cpl_mask),
      .cpl_hdr      (cpl_hdr),
      .rx_hold      (rx_hold),
      .lk_room      (lk_room),
      .miss_valid   (miss_valid),
      .miss_kind    (miss_kind),
      .miss_func    (miss_func),
      .miss_page    (miss_page),
      .clr_valid    (clr_valid),
      .clr_func     (clr_func),
      .clr_page     (clr_page),
      .clr_mask     (clr_mask),
      .func_clr     (func_clr),
      .inst_keep    (inst_keep),
      .inst_func    (inst_func),
      .inst_page    (inst_page),
      .inst_addr    (inst_addr),
      .inst_untr    (inst_untr),
      .inst_cur     (inst_cur),
      .inst_next    (inst_next),
      .req_valid    (atc_txa_req_valid),
      .req_ready    (txa_atc_req_ready),
      .req_data     (atc_txa_req_data),
      .req_done     (txa_atc_req_done),
      .req_sent     (txa_atc_req_sent),
      .req_done_func(txa_atc_req_func),
      .req_done_tag (txa_atc_req_tag),
      .req_dropped  (req_dropped),
      .stop_valid   (atc_dma_stop_valid),
      .stop_func    (atc_dma_stop_func),
      .stop_cause   (atc_dma_stop_cause),
      .stop_page    (atc_dma_stop_page),
      .err_valid    (atc_ctl_err_valid),
      .err_func     (atc_ctl_err_func),
      .err_hdr      (atc_ctl_err_hdr),
      .ev_req       (ev_req),
      .ev_fault     (ev_fault),
      .ev_unexp     (ev_unexp)
  );

  // INVALIDATION
  assign atc_txa_inv_sop = 1'b1;
  assign atc_txa_inv_eop = 1'b1;

  cm_atc_inval u_inval (
      .clk        (clk),
      .rst_n      (rst_n),
      .inv_valid  (inv_valid),
      .inv_func   (inv_func),
      .inv_itag   (inv_itag),
      .inv_rid    (inv_rid),
      .inv_page   (inv_page),
      .inv_mask   (inv_mask),
      .seq_next   (seq_next),
      .oldest     (dma_atc_oldest),
      .clr_valid  (clr_valid),
      .clr_func   (clr_func),
      .clr_page   (clr_page),
      .clr_mask   (clr_mask),
      .cpl_valid  (atc_txa_inv_valid),
      .cpl_ready  (txa_atc_inv_ready),
      .cpl_data   (atc_txa_inv_data),
      .ev_inval   (ev_inval),
      .ev_sweep   (ev_sweep),
      .number_hold(number_hold)
  );

  // FILL AND CLEAR PULSES
  wire [NF-1:0] one = {{(NF - 1) {1'b0}}, 1'b1};
  reg  [NF-1:0] fill_q;
  reg  [NF-1:0] clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q  <= {NF{1'b0}};
      clear_q <= {NF{1'b0}};
    end else begin
      fill_q <= inst_fill ? (one << inst_func) : {NF{1'b0}};
      clear_q <= (clr_valid ? (one << clr_func) : {NF{1'b0}}) | ats_fall | flr_rise |
          (req_dropped ? (one << txa_atc_req_func) : {NF{1'b0}});
    end
  end

  assign atc_dma_fill  = fill_q;
  assign atc_dma_clear = clear_q;

endmodule
