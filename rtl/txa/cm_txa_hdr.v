// TLP header beat and credit need built from a producer descriptor.
`include "cm_widths.vh"

module cm_txa_hdr #(
    parameter KIND = 0  // 0 completion, 1 posted, 2 translation request
) (
    input  wire [         `CM_BEAT_W-1:0] desc,
    input  wire [`CM_NFUNC*`CM_RID_W-1:0] ctl_rid,
    output reg  [         `CM_BEAT_W-1:0] header,
    output wire [         `CM_FUNC_W-1:0] func,
    output reg  [         `CM_NEED_W-1:0] data_need,
    output wire                           expired,
    output wire                           flr         // completion of a request taken in FLR
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files hold more fields than one module uses.
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KIND_CPL = 0;
  localparam KIND_PST = 1;

  // Translation requests ask for every byte of each translation.
  localparam [3:0] BE_ALL = 4'b1111;

  assign func = desc[CM_CD_FUNC_LO+:CM_FUNC_W];

  // REQUESTER ID OF THE FUNCTION
  reg [CM_RID_W-1:0] rid;
  integer f;

  always @(*) begin
    rid = {CM_RID_W{1'b0}};
    for (f = 0; f < CM_NFUNC; f = f + 1) begin
      if ({26'd0, func} == f) begin
        rid = ctl_rid[f*CM_RID_W+:CM_RID_W];
      end
    end
  end

  // COMPLETION FIELDS
  wire [   CM_RID_W-1:0] cd_rid = desc[CM_CD_RID_LO+:CM_RID_W];
  wire [   CM_TAG_W-1:0] cd_tag = desc[CM_CD_TAG_LO+:CM_TAG_W];
  wire [    CM_TC_W-1:0] cd_tc = desc[CM_CD_TC_LO+:CM_TC_W];
  wire [  CM_ATTR_W-1:0] cd_attr = desc[CM_CD_ATTR_LO+:CM_ATTR_W];
  wire [   CM_CST_W-1:0] cd_status = desc[CM_CD_STATUS_LO+:CM_CST_W];
  wire [    CM_LA_W-1:0] cd_la = desc[CM_CD_LA_LO+:CM_LA_W];
  wire [    CM_BC_W-1:0] cd_bc = desc[CM_CD_BC_LO+:CM_BC_W];
  wire [CM_RD_LEN_W-1:0] cd_len = desc[CM_CD_LEN_LO+:CM_RD_LEN_W];

  // POSTED FIELDS
  wire                   pd_msg = desc[CM_PD_KIND];
  wire [    CM_AT_W-1:0] pd_at = desc[CM_PD_AT_LO+:CM_AT_W];
  wire [    CM_TC_W-1:0] pd_tc = desc[CM_PD_TC_LO+:CM_TC_W];
  wire [  CM_ATTR_W-1:0] pd_attr = desc[CM_PD_ATTR_LO+:CM_ATTR_W];
  wire [   CM_LEN_W-1:0] pd_len = desc[CM_PD_LEN_LO+:CM_LEN_W];
  wire [    CM_BE_W-1:0] pd_fbe = desc[CM_PD_FBE_LO+:CM_BE_W];
  wire [    CM_BE_W-1:0] pd_lbe = desc[CM_PD_LBE_LO+:CM_BE_W];
  wire [           63:2] pd_addr = desc[CM_PD_ADDR_LO+2+:62];
  wire [           15:0] pd_dest = desc[CM_PD_DEST_LO+:CM_RID_W];
  wire [            2:0] pd_cc = desc[CM_PD_CC_LO+:3];
  wire [   CM_NITAG-1:0] pd_itag = desc[CM_PD_ITAG_LO+:CM_NITAG];
  wire                   pd_wide = |pd_addr[63:32];

  // TRANSLATION REQUEST FIELDS
  wire [   CM_TAG_W-1:0] td_tag = desc[CM_TD_TAG_LO+:CM_TAG_W];
  wire [   CM_LEN_W-1:0] td_len = desc[CM_TD_LEN_LO+:CM_LEN_W];
  wire [           63:2] td_addr = desc[CM_TD_ADDR_LO+2+:62];

  // DATA CREDITS, a Length of zero meaning 1,024 DW
  wire [            3:0] cd_credits = {1'b0, cd_len[4:2]} + {3'd0, |cd_len[1:0]};
  wire [  CM_NEED_W-1:0] pd_credits = {pd_len == 10'd0, pd_len[9:2]} + {8'd0, |pd_len[1:0]};

  // HEADER
  reg  [           31:0] dw0;
  reg  [           31:0] dw1;
  reg  [           31:0] dw2;
  reg  [           31:0] dw3;

  always @(*) begin
    dw0 = 32'd0;
    dw1 = 32'd0;
    dw2 = 32'd0;
    dw3 = 32'd0;
    data_need = {CM_NEED_W{1'b0}};

    case (KIND)
      KIND_CPL: begin
        dw0[CM_H_FMT_HI:CM_H_FMT_LO] = (cd_len != 5'd0) ? CM_FMT_3DW_D : CM_FMT_3DW;
        dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_CPL;
        dw0[CM_H_T9] = cd_tag[9];
        dw0[CM_H_TC_HI:CM_H_TC_LO] = cd_tc;
        dw0[CM_H_T8] = cd_tag[8];
        dw0[CM_H_ATTR2] = cd_attr[2];
        dw0[CM_H_ATTR_HI:CM_H_ATTR_LO] = cd_attr[1:0];
        dw0[CM_H_LEN_HI:CM_H_LEN_LO] = {5'd0, cd_len};
        dw1[CM_H_CID_HI:CM_H_CID_LO] = rid;
        dw1[CM_H_CST_HI:CM_H_CST_LO] = cd_status;
        dw1[CM_H_BC_HI:CM_H_BC_LO] = cd_bc;
        dw2[CM_H_RID_HI:CM_H_RID_LO] = cd_rid;
        dw2[CM_H_TAG_HI:CM_H_TAG_LO] = cd_tag[7:0];
        dw2[CM_H_LA_HI:CM_H_LA_LO] = cd_la;
        data_need = {5'd0, cd_credits};
      end

      KIND_PST: begin
        dw0[CM_H_TC_HI:CM_H_TC_LO] = pd_tc;
        dw0[CM_H_ATTR2] = pd_attr[2];
        dw0[CM_H_ATTR_HI:CM_H_ATTR_LO] = pd_attr[1:0];
        dw1[CM_H_RID_HI:CM_H_RID_LO] = rid;
        if (pd_msg) begin
          dw0[CM_H_FMT_HI:CM_H_FMT_LO] = CM_FMT_4DW;
          dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_MSG_ID;
          dw1[CM_H_MSG_HI:CM_H_MSG_LO] = CM_MSG_INV_CPL;
          dw2[31:16] = pd_dest;
          dw2[2:0] = pd_cc;
          dw3 = pd_itag;
        end else begin
          dw0[CM_H_FMT_HI:CM_H_FMT_LO] = pd_wide ? CM_FMT_4DW_D : CM_FMT_3DW_D;
          dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_MEM;
          dw0[CM_H_AT_HI:CM_H_AT_LO] = pd_at;
          dw0[CM_H_LEN_HI:CM_H_LEN_LO] = pd_len;
          dw1[CM_H_LBE_HI:CM_H_LBE_LO] = pd_lbe;
          dw1[CM_H_FBE_HI:CM_H_FBE_LO] = pd_fbe;
          if (pd_wide) begin
            dw2 = pd_addr[63:32];
            dw3 = {pd_addr[31:2], 2'b00};
          end else begin
            dw2 = {pd_addr[31:2], 2'b00};
          end
          data_need = pd_credits;
        end
      end

      // TRANSLATION REQUEST
      default: begin
        dw0[CM_H_FMT_HI:CM_H_FMT_LO] = CM_FMT_4DW;
        dw0[CM_H_TYPE_HI:CM_H_TYPE_LO] = CM_TYPE_MEM;
        dw0[CM_H_T9] = td_tag[9];
        dw0[CM_H_T8] = td_tag[8];
        dw0[CM_H_AT_HI:CM_H_AT_LO] = CM_AT_TRANS_REQ;
        dw0[CM_H_LEN_HI:CM_H_LEN_LO] = td_len;
        dw1[CM_H_RID_HI:CM_H_RID_LO] = rid;
        dw1[CM_H_TAG_HI:CM_H_TAG_LO] = td_tag[7:0];
        dw1[CM_H_LBE_HI:CM_H_LBE_LO] = BE_ALL;
        dw1[CM_H_FBE_HI:CM_H_FBE_LO] = BE_ALL;
        dw2 = td_addr[63:32];
        dw3 = {td_addr[31:2], 2'b00};
      end
    endcase

    header = {dw3, dw2, dw1, dw0};
  end

  assign expired = (KIND == KIND_CPL) && desc[CM_CD_EXPIRED];
  assign flr = (KIND == KIND_CPL) && desc[CM_CD_FLR];

endmodule
