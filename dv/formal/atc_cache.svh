  // CACHE UNDER PROOF
  wire         atc_rb_hit;
  wire [ 31:0] atc_rb_rdata;
  wire         atc_rxd_ready;
  wire         atc_dma_lk_ready;
  wire         atc_dma_an_valid;
  wire         atc_dma_an_hit;
  wire         atc_dma_an_untr;
  wire [ 51:0] atc_dma_an_addr;
  wire [  7:0] atc_dma_an_seq;
  wire [ 32:0] atc_dma_fill;
  wire [ 32:0] atc_dma_clear;
  wire         atc_dma_stop_valid;
  wire [  5:0] atc_dma_stop_func;
  wire [  2:0] atc_dma_stop_cause;
  wire [ 51:0] atc_dma_stop_page;
  wire         atc_txa_req_valid;
  wire         atc_txa_req_sop;
  wire         atc_txa_req_eop;
  wire [127:0] atc_txa_req_data;
  wire         atc_txa_inv_valid;
  wire         atc_txa_inv_sop;
  wire         atc_txa_inv_eop;
  wire [127:0] atc_txa_inv_data;
  wire         atc_ctl_err_valid;
  wire [  5:0] atc_ctl_err_func;
  wire [127:0] atc_ctl_err_hdr;

  cm_atc dut (
      .clk(clk),
      .rst_n(rst_n),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .atc_rb_hit(atc_rb_hit),
      .atc_rb_rdata(atc_rb_rdata),
      .ats_en(ats_en),
      .bus_master_en(bus_master_en),
      .ctl_flr_busy(ctl_flr_busy),
      .rxd_atc_valid(rxd_atc_valid),
      .atc_rxd_ready(atc_rxd_ready),
      .rxd_atc_sop(rxd_atc_sop),
      .rxd_atc_eop(rxd_atc_eop),
      .rxd_atc_data(rxd_atc_data),
      .rxd_atc_func(rxd_atc_func),
      .dma_atc_lk_valid(dma_atc_lk_valid),
      .atc_dma_lk_ready(atc_dma_lk_ready),
      .dma_atc_lk_kind(dma_atc_lk_kind),
      .dma_atc_lk_func(dma_atc_lk_func),
      .dma_atc_lk_page(dma_atc_lk_page),
      .atc_dma_an_valid(atc_dma_an_valid),
      .atc_dma_an_hit(atc_dma_an_hit),
      .atc_dma_an_untr(atc_dma_an_untr),
      .atc_dma_an_addr(atc_dma_an_addr),
      .atc_dma_an_seq(atc_dma_an_seq),
      .atc_dma_fill(atc_dma_fill),
      .atc_dma_clear(atc_dma_clear),
      .atc_dma_stop_valid(atc_dma_stop_valid),
      .atc_dma_stop_func(atc_dma_stop_func),
      .atc_dma_stop_cause(atc_dma_stop_cause),
      .atc_dma_stop_page(atc_dma_stop_page),
      .dma_atc_ring_on(dma_atc_ring_on),
      .dma_atc_oldest(dma_atc_oldest),
      .atc_txa_req_valid(atc_txa_req_valid),
      .txa_atc_req_ready(txa_atc_req_ready),
      .atc_txa_req_sop(atc_txa_req_sop),
      .atc_txa_req_eop(atc_txa_req_eop),
      .atc_txa_req_data(atc_txa_req_data),
      .atc_txa_inv_valid(atc_txa_inv_valid),
      .txa_atc_inv_ready(txa_atc_inv_ready),
      .atc_txa_inv_sop(atc_txa_inv_sop),
      .atc_txa_inv_eop(atc_txa_inv_eop),
      .atc_txa_inv_data(atc_txa_inv_data),
      .atc_ctl_err_valid(atc_ctl_err_valid),
      .atc_ctl_err_func(atc_ctl_err_func),
      .atc_ctl_err_hdr(atc_ctl_err_hdr)
  );
