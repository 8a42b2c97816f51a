// Completion descriptor beat and entropy payload header of the held-read lanes.

// DESCRIPTOR BEAT
function [CM_BEAT_W-1:0] cm_cpl_desc;
  input [5:0] func;
  input [15:0] rid;
  input [9:0] tag;
  input [2:0] tc;
  input [2:0] attr;
  input [6:0] la;
  input [11:0] bc;
  input [4:0] len;
  input expired;
  begin
    cm_cpl_desc = {CM_BEAT_W{1'b0}};
    cm_cpl_desc[CM_CD_FUNC_LO+:6] = func;
    cm_cpl_desc[CM_CD_RID_LO+:16] = rid;
    cm_cpl_desc[CM_CD_TAG_LO+:10] = tag;
    cm_cpl_desc[CM_CD_TC_LO+:3] = tc;
    cm_cpl_desc[CM_CD_ATTR_LO+:3] = attr;
    cm_cpl_desc[CM_CD_STATUS_LO+:3] = CM_CPL_SC;
    cm_cpl_desc[CM_CD_LA_LO+:7] = la;
    cm_cpl_desc[CM_CD_BC_LO+:12] = bc;
    cm_cpl_desc[CM_CD_LEN_LO+:5] = len;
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
