interface cm_top_if (
    input logic clk
);
  logic           rst_n;

  logic           rx_valid;
  logic           rx_ready;
  logic           rx_sop;
  logic           rx_eop;
  logic   [127:0] rx_data;
  logic   [  5:0] rx_func;
  logic           rx_np_ok;

  logic           tx_valid;
  logic           tx_ready;
  logic           tx_sop;
  logic           tx_eop;
  logic   [127:0] tx_data;

  logic   [  7:0] cred_ph_limit;
  logic   [ 11:0] cred_pd_limit;
  logic   [  7:0] cred_nph_limit;
  logic   [ 11:0] cred_npd_limit;
  logic   [  7:0] cred_cplh_limit;
  logic   [ 11:0] cred_cpld_limit;
  logic           cred_ph_inf;
  logic           cred_pd_inf;
  logic           cred_nph_inf;
  logic           cred_npd_inf;
  logic           cred_cplh_inf;
  logic           cred_cpld_inf;

  logic   [ 32:0] flr_req;
  logic   [ 32:0] flr_done;
  logic   [ 32:0] bus_master_en;
  logic   [ 32:0] msix_en;
  logic   [ 32:0] msix_fmask;
  logic   [ 32:0] ats_en;
  logic           vf_enable;
  logic   [  5:0] num_vfs;
  logic   [ 15:0] pf_rid;
  logic   [ 15:0] first_vf_offset;
  logic   [ 15:0] vf_stride;

  logic           err_valid;
  logic           err_ready;
  logic   [  5:0] err_func;
  logic   [  2:0] err_type;
  logic           err_hdr_valid;
  logic           err_overflow;
  logic   [127:0] err_hdr;

  logic   [  3:0] src_bit;
  logic   [  3:0] src_valid;

  // The seed port is idle unless a test drives it
  logic           seed_req_valid = 1'b0;
  logic           seed_req_ready;
  logic   [  5:0] seed_req_instance = '0;
  logic           seed_req_gen = 1'b0;
  logic           seed_rsp_valid;
  logic           seed_rsp_ready = 1'b1;
  logic   [  5:0] seed_rsp_instance;
  logic           seed_rsp_gen;
  logic   [127:0] seed_rsp_data;
  logic           seed_rsp_last;
  logic   [  1:0] seed_rsp_status;

  // Testbench time base
  longint         cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
