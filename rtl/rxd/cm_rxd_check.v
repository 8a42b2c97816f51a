// Request checks in the specification's order, turning one TLP record into a plan.
`include "cm_widths.vh"

module cm_rxd_check (
    // RECORD
    input wire [`CM_BEAT_W-1:0] rec_hdr,
    input wire [`CM_FUNC_W-1:0] rec_func,
    input wire                  rec_beats_ok,
    input wire                  rec_func_ok,
    input wire                  rec_atc_long,
    input wire                  rec_prefixed,

    // PLAN
    output wire                      plan_np,        // a completion is owed
    output wire                      plan_err,
    output wire [`CM_ERR_TYPE_W-1:0] plan_err_type,
    output wire [               2:0] plan_status,    // completion status when no unit answers it
    output wire                      plan_bus,       // register access
    output wire                      plan_write,
    output wire                      plan_two,       // 2-DW access
    output wire                      plan_hrt,       // entropy-window read
    output wire [              15:0] plan_addr,
    output wire [               3:0] plan_fbe,
    output wire [               3:0] plan_lbe,
    output wire [     `CM_RID_W-1:0] plan_rid,
    output wire [     `CM_TAG_W-1:0] plan_tag,
    output wire [      `CM_TC_W-1:0] plan_tc,
    output wire [    `CM_ATTR_W-1:0] plan_attr,
    output wire [  `CM_RD_LEN_W-1:0] plan_len,
    output wire [      `CM_LA_W-1:0] plan_la,
    output wire [      `CM_BC_W-1:0] plan_bc
);

  // Shared tables define more than one unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REG_MAX_DW = 11'd2;
  localparam RG_REGS = 4'd0;
  localparam RG_WINDOW = 4'd1;
  localparam RG_MSIX = 4'd2;
  localparam RG_PBA = 4'd3;

  // HEADER FIELDS
  wire [31:0] dw0 = rec_hdr[31:0];
  wire [31:0] dw1 = rec_hdr[63:32];
  wire [31:0] dw2 = rec_hdr[95:64];
  wire [31:0] dw3 = rec_hdr[127:96];

  wire [ 2:0] fmt = dw0[CM_H_FMT_HI:CM_H_FMT_LO];
  wire [ 4:0] tlp_type = dw0[CM_H_TYPE_HI:CM_H_TYPE_LO];
  wire [ 9:0] len_field = dw0[CM_H_LEN_HI:CM_H_LEN_LO];
  wire [10:0] len = (len_field == 10'd0) ? 11'd1024 : {1'b0, len_field};
  wire [ 3:0] fbe = dw1[CM_H_FBE_HI:CM_H_FBE_LO];
  wire [ 3:0] lbe = dw1[CM_H_LBE_HI:CM_H_LBE_LO];
  wire [ 7:0] code = dw1[CM_H_MSG_HI:CM_H_MSG_LO];
  // BAR0 is aligned to its size, so only the offset bits take part.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] addr = fmt[0] ? dw3 : dw2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign plan_rid  = dw1[CM_H_RID_HI:CM_H_RID_LO];
  assign plan_tag  = {dw0[CM_H_T9], dw0[CM_H_T8], dw1[CM_H_TAG_HI:CM_H_TAG_LO]};
  assign plan_tc   = dw0[CM_H_TC_HI:CM_H_TC_LO];
  assign plan_attr = {dw0[CM_H_ATTR2], dw0[CM_H_ATTR_HI:CM_H_ATTR_LO]};
  assign plan_fbe  = fbe;
  assign plan_lbe  = lbe;

  // CLASS
  wire prefix = fmt[2];
  wire with_data = fmt[1];
  wire mem_rd = !prefix && !with_data && (tlp_type == CM_TYPE_MEM);
  wire mem_wr = !prefix && with_data && (tlp_type == CM_TYPE_MEM);
  wire mem = mem_rd || mem_wr;
  wire mem_any = mem || (!prefix && (tlp_type == CM_TYPE_MEM_LK));
  wire cpl = !prefix && !fmt[0] && (tlp_type == CM_TYPE_CPL);
  wire inv = (fmt == CM_FMT_4DW_D) && (tlp_type == CM_TYPE_MSG_ID) && (code == CM_MSG_INV_REQ);

  assign plan_np = !prefix && (((tlp_type == CM_TYPE_MEM) && !with_data)
      || ((tlp_type == CM_TYPE_MEM_LK) && !with_data)
      || (tlp_type == CM_TYPE_IO)
      || (tlp_type == CM_TYPE_CFG0)
      || (tlp_type == CM_TYPE_CFG1)
      || (tlp_type == 5'b01100)
      || (tlp_type == 5'b01101)
      || (tlp_type == 5'b01110));

  // BYTE ENABLE RULES
  wire fbe_tail = (fbe == 4'b1111) || (fbe == 4'b1110) || (fbe == 4'b1100) || (fbe == 4'b1000);
  wire lbe_head = (lbe == 4'b1111) || (lbe == 4'b0111) || (lbe == 4'b0011) || (lbe == 4'b0001);
  wire be_packed = (len > 11'd2) || ((len == 11'd2) && addr[2]);
  wire be_bad = (len == 11'd1) ? (lbe != 4'b0000)
      : ((fbe == 4'b0000) || (lbe == 4'b0000) || (be_packed && !(fbe_tail && lbe_head)));

  wire [11:0] page_end = {2'b00, addr[11:2]} + {1'b0, len};
  wire cross_4k = page_end > 12'd1024;

  // BAR OFFSET AND REGION
  wire [15:2] offset = (rec_func == 6'd0) ? addr[15:2] : {2'b00, addr[13:2]};
  wire [3:0] region = offset[15:12];
  wire in_regs = (region == RG_REGS) || (region > RG_PBA);
  wire in_window = region == RG_WINDOW;
  wire in_msix = (region == RG_MSIX) || (region == RG_PBA);

  assign plan_addr = {offset[15:2], 2'b00};

  // ACCESS RULES
  wire regs_ok = len <= REG_MAX_DW;
  wire window_ok = mem_rd && (len <= CM_RD_MAX_DW);
  wire msix_ok = (len == 11'd1) || ((len == 11'd2) && (fbe == 4'b1111) && (lbe == 4'b1111));
  wire rule_ok = in_regs ? regs_ok : in_window ? window_ok : msix_ok;

  // CHECK ORDER
  wire malformed = prefix || !rec_beats_ok || rec_atc_long || (mem && (cross_4k || be_bad));
  wire poisoned = dw0[CM_H_EP];
  wire unsupported = !(mem || cpl || inv);
  wire func_bad = (mem || inv) && !rec_func_ok;
  wire rule_bad = mem && !rule_ok;

  wire [CM_ERR_TYPE_W-1:0] err_type = malformed ? CM_ERR_MALFORMED
      : rec_prefixed ? CM_ERR_UR
      : poisoned ? CM_ERR_POISONED
      : (unsupported || func_bad || !rule_bad) ? CM_ERR_UR
      : CM_ERR_CA;

  wire early_err = malformed || rec_prefixed || poisoned || unsupported || func_bad;
  wire any_err = early_err || rule_bad;

  assign plan_err      = any_err;
  assign plan_err_type = err_type;
  assign plan_status   = (any_err && (err_type == CM_ERR_CA)) ? CM_CPL_CA : CM_CPL_UR;
  assign plan_bus      = !any_err && mem && (in_regs || in_msix);
  assign plan_write    = mem_wr;
  assign plan_two      = len == 11'd2;
  assign plan_hrt      = !any_err && mem_rd && in_window;

  // BYTE COUNT AND LOWER ADDRESS
  wire [1:0] lead = fbe[0] ? 2'd0 : fbe[1] ? 2'd1 : fbe[2] ? 2'd2 : (fbe[3] ? 2'd3 : 2'd0);
  wire [1:0] trail_last = lbe[3] ? 2'd0 : lbe[2] ? 2'd1 : lbe[1] ? 2'd2 : 2'd3;
  wire [1:0] trail_first = fbe[3] ? 2'd0 : fbe[2] ? 2'd1 : fbe[1] ? 2'd2 : 2'd3;
  wire [12:0] bytes_one = (fbe == 4'b0000) ? 13'd1 : 13'd4 - {11'd0, lead} - {11'd0, trail_first};
  wire [12:0] bytes_many = {len, 2'b00} - {11'd0, lead} - {11'd0, trail_last};
  wire [12:0] bytes = (len == 11'd1) ? bytes_one : bytes_many;

  // A byte count of 4,096 wraps to 0 as the Base Specification encodes it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bytes_top = bytes[12];
  /* verilator lint_on UNUSEDSIGNAL */

  assign plan_bc  = mem_any ? bytes[11:0] : 12'd4;
  assign plan_la  = mem_any ? {addr[6:2], lead} : 7'd0;
  assign plan_len = len[4:0];

endmodule
