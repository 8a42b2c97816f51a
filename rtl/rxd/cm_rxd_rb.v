// Register bus issue and answer collection, ending each TLP in one result.
`include "cm_widths.vh"

module cm_rxd_rb (
    input wire clk,
    input wire rst_n,

    // PLAN FROM THE CHECK STAGE
    input  wire                      in_valid,
    output wire                      in_take,
    input  wire                      in_np,
    input  wire                      in_err,
    input  wire [`CM_ERR_TYPE_W-1:0] in_err_type,
    input  wire [               2:0] in_status,
    input  wire                      in_bus,
    input  wire                      in_write,
    input  wire                      in_two,
    input  wire                      in_hrt,
    input  wire                      in_flr,       // request taken while its function was in FLR
    input  wire [              15:0] in_addr,
    input  wire [               3:0] in_fbe,
    input  wire [               3:0] in_lbe,
    input  wire [ `CM_RB_DATA_W-1:0] in_wdata,
    input  wire [      `CM_RI_W-1:0] in_info,
    input  wire [    `CM_BEAT_W-1:0] in_hdr,
    input  wire [    `CM_TIME_W-1:0] in_time,

    // REGISTER BUS
    output wire                             rb_valid,
    output wire                             rb_write,
    output wire [           `CM_FUNC_W-1:0] rb_func,
    output wire [                     15:0] rb_addr,
    output wire [                     31:0] rb_wdata,
    output wire [                      3:0] rb_be,
    input  wire [         `CM_RB_UNITS-1:0] rb_hit_in,
    input  wire [`CM_RB_UNITS*`CM_DW_W-1:0] rb_rdata_in,

    // ERROR REPORT
    output reg                      rxd_ctl_err_valid,
    output reg [    `CM_FUNC_W-1:0] rxd_ctl_err_func,
    output reg [`CM_ERR_TYPE_W-1:0] rxd_ctl_err_type,
    output reg [    `CM_BEAT_W-1:0] rxd_ctl_err_hdr,

    // RESULT TO THE NON-POSTED QUEUES
    output reg                     res_cpl_valid,
    output reg                     res_hrt_valid,
    output reg [     `CM_RI_W-1:0] res_info_q,
    output reg [              2:0] res_status_q,
    output reg [`CM_RB_DATA_W-1:0] res_data_q,
    output reg [   `CM_TIME_W-1:0] res_time_q,
    output reg                     res_flr_q
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INFO_W = CM_RI_W;
  localparam UNITS = CM_RB_UNITS;

  // STAGE 2: ISSUE
  reg                      s2_valid;
  reg                      s2_second;
  reg                      s2_np;
  reg                      s2_err;
  reg  [CM_ERR_TYPE_W-1:0] s2_err_type;
  reg  [              2:0] s2_status;
  reg                      s2_bus;
  reg                      s2_write;
  reg                      s2_two;
  reg                      s2_hrt;
  reg                      s2_flr;
  reg  [             15:0] s2_addr;
  reg  [             15:0] s2_addr_next;
  reg  [              3:0] s2_fbe;
  reg  [              3:0] s2_lbe;
  reg  [             63:0] s2_wdata;
  reg  [       INFO_W-1:0] s2_info;
  reg  [    CM_BEAT_W-1:0] s2_hdr;
  reg  [    CM_TIME_W-1:0] s2_time;

  // A 2-DW access holds the stage for a second bus cycle.
  wire                     s2_hold = s2_valid && s2_bus && s2_two && !s2_second;

  assign in_take = !s2_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_second    <= 1'b0;
      s2_np        <= 1'b0;
      s2_err       <= 1'b0;
      s2_err_type  <= 3'b0;
      s2_status    <= 3'b0;
      s2_bus       <= 1'b0;
      s2_write     <= 1'b0;
      s2_two       <= 1'b0;
      s2_hrt       <= 1'b0;
      s2_flr       <= 1'b0;
      s2_addr      <= 16'b0;
      s2_addr_next <= 16'b0;
      s2_fbe       <= 4'b0;
      s2_lbe       <= 4'b0;
      s2_wdata     <= 64'b0;
      s2_info      <= {INFO_W{1'b0}};
      s2_hdr       <= 128'b0;
      s2_time      <= 12'b0;
    end else if (s2_hold) begin
      s2_second <= 1'b1;
    end else begin
      s2_valid     <= in_valid;
      s2_second    <= 1'b0;
      s2_np        <= in_np;
      s2_err       <= in_err;
      s2_err_type  <= in_err_type;
      s2_status    <= in_status;
      s2_bus       <= in_bus;
      s2_write     <= in_write;
      s2_two       <= in_two;
      s2_hrt       <= in_hrt;
      s2_flr       <= in_flr;
      s2_addr      <= in_addr;
      s2_addr_next <= {in_addr[15:2] + 1'b1, 2'b00};
      s2_fbe       <= in_fbe;
      s2_lbe       <= in_lbe;
      s2_wdata     <= in_wdata;
      s2_info      <= in_info;
      s2_hdr       <= in_hdr;
      s2_time      <= in_time;
    end
  end

  assign rb_valid = s2_valid && s2_bus;
  assign rb_write = s2_write;
  assign rb_func  = s2_info[CM_RI_FUNC_LO+:CM_FUNC_W];
  assign rb_addr  = s2_second ? s2_addr_next : s2_addr;
  assign rb_wdata = s2_second ? s2_wdata[63:32] : s2_wdata[31:0];
  assign rb_be    = s2_second ? s2_lbe : s2_fbe;

  // STAGE 3: ANSWER
  reg                     s3_valid;
  reg                     s3_last;
  reg                     s3_np;
  reg                     s3_err;
  reg [CM_ERR_TYPE_W-1:0] s3_err_type;
  reg [              2:0] s3_status;
  reg                     s3_bus;
  reg                     s3_two;
  reg                     s3_hrt;
  reg                     s3_flr;
  reg [       INFO_W-1:0] s3_info;
  reg [    CM_BEAT_W-1:0] s3_hdr;
  reg [    CM_TIME_W-1:0] s3_time;
  reg                     s3_first_hit;
  reg [             31:0] s3_first_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid    <= 1'b0;
      s3_last     <= 1'b0;
      s3_np       <= 1'b0;
      s3_err      <= 1'b0;
      s3_err_type <= 3'b0;
      s3_status   <= 3'b0;
      s3_bus      <= 1'b0;
      s3_two      <= 1'b0;
      s3_hrt      <= 1'b0;
      s3_flr      <= 1'b0;
      s3_info     <= {INFO_W{1'b0}};
      s3_hdr      <= 128'b0;
      s3_time     <= 12'b0;
    end else begin
      s3_valid    <= s2_valid;
      s3_last     <= !s2_hold;
      s3_np       <= s2_np;
      s3_err      <= s2_err;
      s3_err_type <= s2_err_type;
      s3_status   <= s2_status;
      s3_bus      <= s2_bus;
      s3_two      <= s2_two;
      s3_hrt      <= s2_hrt;
      s3_flr      <= s2_flr;
      s3_info     <= s2_info;
      s3_hdr      <= s2_hdr;
      s3_time     <= s2_time;
    end
  end

  // ANSWER MERGE
  reg [31:0] bus_rdata;
  integer u;

  always @* begin
    bus_rdata = 32'b0;
    for (u = 0; u < UNITS; u = u + 1) begin
      bus_rdata = bus_rdata | rb_rdata_in[CM_DW_W*u+:CM_DW_W];
    end
  end

  wire bus_hit = |rb_hit_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_first_hit  <= 1'b0;
      s3_first_data <= 32'b0;
    end else if (s3_valid && !s3_last) begin
      s3_first_hit  <= bus_hit;
      s3_first_data <= bus_rdata;
    end
  end

  // An access with any DW unanswered is unmapped as a whole.
  wire s3_miss = s3_bus && (!bus_hit || (s3_two && !s3_first_hit));
  wire s3_done = s3_valid && s3_last;
  wire end_err = s3_bus ? s3_miss : s3_err;
  wire [CM_ERR_TYPE_W-1:0] end_err_type = s3_bus ? CM_ERR_UR : s3_err_type;
  wire [2:0] end_status = s3_bus ? (s3_miss ? CM_CPL_UR : CM_CPL_SC) : s3_status;
  wire [CM_RB_DATA_W-1:0] end_data = s3_two ? {bus_rdata, s3_first_data} : {32'b0, bus_rdata};
  wire end_payload = s3_bus && !s3_miss;

  // STAGE 4: RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_ctl_err_valid <= 1'b0;
      rxd_ctl_err_func  <= {CM_FUNC_W{1'b0}};
      rxd_ctl_err_type  <= {CM_ERR_TYPE_W{1'b0}};
      rxd_ctl_err_hdr   <= {CM_BEAT_W{1'b0}};
      res_cpl_valid     <= 1'b0;
      res_hrt_valid     <= 1'b0;
      res_info_q        <= {INFO_W{1'b0}};
      res_status_q      <= 3'b0;
      res_data_q        <= {CM_RB_DATA_W{1'b0}};
      res_time_q        <= {CM_TIME_W{1'b0}};
      res_flr_q         <= 1'b0;
    end else begin
      rxd_ctl_err_valid <= s3_done && end_err;
      rxd_ctl_err_func <= s3_info[CM_RI_FUNC_LO+:CM_FUNC_W];
      rxd_ctl_err_type <= end_err_type;
      rxd_ctl_err_hdr <= s3_hdr;
      res_cpl_valid <= s3_done && s3_np && !s3_hrt;
      res_hrt_valid <= s3_done && s3_np && s3_hrt;
      res_info_q <= {
        s3_info[INFO_W-1:CM_RD_LEN_W],
        (end_payload || s3_hrt) ? s3_info[CM_RD_LEN_W-1:0] : {CM_RD_LEN_W{1'b0}}
      };
      res_status_q <= end_status;
      res_data_q <= end_data;
      res_time_q <= s3_time;
      res_flr_q <= s3_flr;
    end
  end

endmodule
