// TLP header fields, codes and the TX arbiter's descriptor beats.
`include "cm_widths.vh"

// BEATS
// A header beat holds DW0 in bits 31:0 up to DW3 in bits 127:96; a 3-DW header
// leaves bits 127:96 zero. Fields inside a header DW use the Base Specification
// numbering (Fmt in bits 31:29 of DW0). Payload bytes are little endian: the
// byte at the lowest address sits in bits 7:0 of its DW.
localparam CM_BEAT_W = `CM_BEAT_W;
localparam CM_DW_W = `CM_DW_W;

// FIELD WIDTHS
localparam CM_LEN_W = 10;  // Length, in DW
localparam CM_AT_W = 2;
localparam CM_BE_W = 4;
localparam CM_CST_W = 3;
localparam CM_ADDR_W = 64;

// FLOW CONTROL
localparam CM_CRED_HDR_W = `CM_CRED_HDR_W;
localparam CM_CRED_DATA_W = `CM_CRED_DATA_W;
localparam CM_NEED_W = `CM_NEED_W;  // data credits of one TLP, 4 DW each
localparam CM_SNAP_W = `CM_SNAP_W;  // posted TLPs counted by the TX arbiter

// TRANSLATION QUEUE ENTRY
// An RX beat bound for the translation cache, with its function and framing.
localparam CM_AQ_FUNC_LO = CM_BEAT_W;
localparam CM_AQ_EOP = CM_AQ_FUNC_LO + 6;  // after the 6-bit function
localparam CM_AQ_SOP = CM_AQ_EOP + 1;
localparam CM_AQ_W = `CM_AQ_W;

// TX ARBITER
localparam CM_TXA_PORTS = `CM_TXA_PORTS;
localparam CM_TXA_PORT_W = `CM_TXA_PORT_W;

// DW0
localparam CM_H_FMT_HI = 31;
localparam CM_H_FMT_LO = 29;
localparam CM_H_TYPE_HI = 28;
localparam CM_H_TYPE_LO = 24;
localparam CM_H_T9 = 23;
localparam CM_H_TC_HI = 22;
localparam CM_H_TC_LO = 20;
localparam CM_H_T8 = 19;
localparam CM_H_ATTR2 = 18;  // ID-based ordering
localparam CM_H_LN = 17;
localparam CM_H_TH = 16;
localparam CM_H_TD = 15;
localparam CM_H_EP = 14;
localparam CM_H_ATTR_HI = 13;  // relaxed ordering, no snoop
localparam CM_H_ATTR_LO = 12;
localparam CM_H_AT_HI = 11;
localparam CM_H_AT_LO = 10;
localparam CM_H_LEN_HI = 9;
localparam CM_H_LEN_LO = 0;

// DW1 of a request or message (bit numbers inside the DW)
localparam CM_H_RID_HI = 31;
localparam CM_H_RID_LO = 16;
localparam CM_H_TAG_HI = 15;
localparam CM_H_TAG_LO = 8;
localparam CM_H_LBE_HI = 7;  // request: last DW byte enables
localparam CM_H_LBE_LO = 4;
localparam CM_H_FBE_HI = 3;  // request: first DW byte enables
localparam CM_H_FBE_LO = 0;
localparam CM_H_MSG_HI = 7;  // message: message code
localparam CM_H_MSG_LO = 0;

// DW1 and DW2 of a completion
localparam CM_H_CID_HI = 31;
localparam CM_H_CID_LO = 16;
localparam CM_H_CST_HI = 15;
localparam CM_H_CST_LO = 13;
localparam CM_H_BCM = 12;
localparam CM_H_BC_HI = 11;
localparam CM_H_BC_LO = 0;
localparam CM_H_LA_HI = 6;  // DW2: lower address
localparam CM_H_LA_LO = 0;

// FMT AND TYPE
localparam CM_FMT_3DW = 3'b000;
localparam CM_FMT_4DW = 3'b001;
localparam CM_FMT_3DW_D = 3'b010;
localparam CM_FMT_4DW_D = 3'b011;
localparam CM_FMT_PREFIX = 3'b100;

localparam CM_TYPE_MEM = 5'b00000;
localparam CM_TYPE_MEM_LK = 5'b00001;
localparam CM_TYPE_IO = 5'b00010;
localparam CM_TYPE_CFG0 = 5'b00100;
localparam CM_TYPE_CFG1 = 5'b00101;
localparam CM_TYPE_CPL = 5'b01010;
localparam CM_TYPE_CPL_LK = 5'b01011;
localparam CM_TYPE_MSG_ID = 5'b10010;  // message routed by ID
localparam CM_TYPE_MSG_HI = 5'b10111;  // messages are 1_0rrr

localparam CM_MSG_INV_REQ = 8'h01;
localparam CM_MSG_INV_CPL = 8'h02;

// Address type
localparam CM_AT_UNTRANSLATED = 2'b00;
localparam CM_AT_TRANS_REQ = 2'b01;
localparam CM_AT_TRANSLATED = 2'b10;

// Completion status
localparam CM_CPL_SC = 3'b000;
localparam CM_CPL_UR = 3'b001;
localparam CM_CPL_CA = 3'b100;

// COMPLETION DESCRIPTOR
// First beat on the rxd and hrt ports of the TX arbiter. The arbiter turns it
// into a Cpl or CplD header; the payload beats that follow go out unchanged.
localparam CM_CD_FUNC_LO = 0;  // 6 bits, completer function
localparam CM_CD_RID_LO = 6;  // 16 bits, requester ID
localparam CM_CD_TAG_LO = 22;  // 10 bits
localparam CM_CD_TC_LO = 32;  // 3 bits
localparam CM_CD_ATTR_LO = 35;  // 3 bits, {IDO, RO, NS}
localparam CM_CD_STATUS_LO = 38;  // 3 bits
localparam CM_CD_LA_LO = 41;  // 7 bits, lower address
localparam CM_CD_BC_LO = 48;  // 12 bits, byte count
localparam CM_CD_LEN_LO = 60;  // 5 bits, payload DW, 0 for a Cpl
localparam CM_CD_EXPIRED = 65;  // held read past its deadline
localparam CM_CD_FLR = 66;  // request taken while its function was in FLR

// POSTED DESCRIPTOR
// First beat on the posted port; kind selects a MemWr or an invalidate
// completion message. A MemWr above 4 GiB gets a 4-DW header.
localparam CM_PD_FUNC_LO = 0;  // 6 bits
localparam CM_PD_KIND = 6;  // 0 MemWr, 1 invalidate completion
localparam CM_PD_AT_LO = 7;  // 2 bits
localparam CM_PD_TC_LO = 9;  // 3 bits
localparam CM_PD_ATTR_LO = 12;  // 3 bits
localparam CM_PD_LEN_LO = 15;  // 10 bits
localparam CM_PD_FBE_LO = 25;  // 4 bits
localparam CM_PD_LBE_LO = 29;  // 4 bits
localparam CM_PD_ADDR_LO = 64;  // 64 bits, MemWr
localparam CM_PD_DEST_LO = 64;  // 16 bits, message: translation agent ID
localparam CM_PD_CC_LO = 80;  // 3 bits, message: completion count
localparam CM_PD_ITAG_LO = 96;  // 32 bits, message: ITag vector

// TRANSLATION REQUEST DESCRIPTOR
localparam CM_TD_FUNC_LO = 0;  // 6 bits
localparam CM_TD_TAG_LO = 6;  // 10 bits
localparam CM_TD_LEN_LO = 16;  // 10 bits, two DW per translation
localparam CM_TD_ADDR_LO = 64;  // 64 bits, untranslated, page aligned

// HELD-READ PAYLOAD HEADER
// DW0 of every entropy-window completion.
localparam CM_EH_BYTES_LO = 0;  // 8 bits, valid bytes after the header
localparam CM_EH_STATE_LO = 8;  // 8 bits, 2 per source
localparam CM_EH_BUSY = 16;
localparam CM_EH_EXPIRED = 17;
localparam CM_EH_RESET = 18;
localparam CM_EH_CND_OK = 19;

// ERROR TYPES
localparam CM_ERR_UR = 3'd0;
localparam CM_ERR_CA = 3'd1;
localparam CM_ERR_POISONED = 3'd2;
localparam CM_ERR_MALFORMED = 3'd3;
localparam CM_ERR_UNEXP_CPL = 3'd4;
localparam CM_ERR_CORR_INT = 3'd5;
localparam CM_ERR_UNCORR_INT = 3'd6;

// TRANSLATION COMPLETION DATA
// Second data DW of an entry, in header-DW bit numbering; the first data DW
// holds translated address bits 63:32.
localparam CM_XC_R = 0;
localparam CM_XC_W = 1;
localparam CM_XC_U = 2;
localparam CM_XC_N = 10;
localparam CM_XC_S = 11;
localparam CM_XC_ADDR_LO = 12;

// INVALIDATE REQUEST
// ITag in bits 4:0 of the tag field of DW1; DW2 bits 31:16 the device ID.
// Data as a translation completion entry: address bits 63:32, then 31:12
// with S in bit 11.
localparam CM_INV_ITAG_LO = 8;
localparam CM_INV_ITAG_W = 5;

