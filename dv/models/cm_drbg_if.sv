interface cm_drbg_if (
    input logic clk
);
  logic         rst_n;

  logic         cmd_valid;
  logic         cmd_ready;
  logic         cmd_sop;
  logic         cmd_eop;
  logic [127:0] cmd_data;

  logic         rsp_valid;
  logic         rsp_ready;
  logic [127:0] rsp_data;
  logic [  5:0] rsp_instance;
  logic [  7:0] rsp_tag;
  logic         rsp_last;
  logic [  2:0] rsp_status;

  logic         seed_req_valid;
  logic         seed_req_ready;
  logic [  5:0] seed_req_instance;
  logic         seed_req_gen;

  logic         seed_rsp_valid;
  logic         seed_rsp_ready;
  logic [  5:0] seed_rsp_instance;
  logic         seed_rsp_gen;
  logic [127:0] seed_rsp_data;
  logic         seed_rsp_last;
  logic [  1:0] seed_rsp_status;

  logic         reg_valid;
  logic         reg_ready;
  logic         reg_write;
  logic [  9:0] reg_addr;
  logic [ 31:0] reg_wdata;
  logic         reg_rvalid;
  logic [ 31:0] reg_rdata;

  logic [ 32:0] flr_req;
  logic [ 32:0] flr_done;

  logic         err_valid;
  logic [  5:0] err_instance;
  logic [  1:0] err_cause;
  logic         kat_fail;

  // Testbench time base
  longint       cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
