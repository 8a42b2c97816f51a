// Completion descriptor beat and entropy payload header of the held-read lanes.

// DESCRIPTOR BEAT
function [CM_BEAT_W-1:0] cm_cpl_desc;
  input [CM_FUNC_W-1:0] func;
  input [CM_RID_W-1:0] rid;
  input [CM_TAG_W-1:0] tag;
  input [CM_TC_W-1:0] tc;
  input [CM_ATTR_W-1:0] attr;
  input [CM_CST_W-1:0] status;
  input [CM_LA_W-1:0] la;
  input [CM_BC_W-1:0] bc;
  input [CM_RD_LEN_W-1:0] len;
  input expired;
  begin
    cm_cpl_desc = {CM_BEAT_W{1'b0}};
    cm_cpl_desc[CM_CD_FUNC_LO+:CM_FUNC_W] = func;
    cm_cpl_desc[CM_CD_RID_LO+:CM_RID_W] = rid;
    cm_cpl_desc[CM_CD_TAG_LO+:CM_TAG_W] = tag;
    cm_cpl_desc[CM_CD_TC_LO+:CM_TC_W] = tc;
    cm_cpl_desc[CM_CD_ATTR_LO+:CM_ATTR_W] = attr;
    cm_cpl_desc[CM_CD_STATUS_LO+:CM_CST_W] = status;
    cm_cpl_desc[CM_CD_LA_LO+:CM_LA_W] = la;
    cm_cpl_desc[CM_CD_BC_LO+:CM_BC_W] = bc;
    cm_cpl_desc[CM_CD_LEN_LO+:CM_RD_LEN_W] = len;
    cm_cpl_desc[CM_CD_EXPIRED] = expired;
  end
endfunction

// PAYLOAD HEADER DW
function [CM_DW_W-1:0] cm_cpl_payload_hdr;
  input [7:0] bytes;
  input [7:0] src_state;
  input busy;
  input expired;
  input reset;
  input kat_ok;
  begin
    cm_cpl_payload_hdr = {CM_DW_W{1'b0}};
    cm_cpl_payload_hdr[CM_EH_BYTES_LO+:8] = bytes;
    cm_cpl_payload_hdr[CM_EH_STATE_LO+:8] = src_state;
    cm_cpl_payload_hdr[CM_EH_BUSY] = busy;
    cm_cpl_payload_hdr[CM_EH_EXPIRED] = expired;
    cm_cpl_payload_hdr[CM_EH_RESET] = reset;
    cm_cpl_payload_hdr[CM_EH_CND_OK] = kat_ok;
  end
endfunction
