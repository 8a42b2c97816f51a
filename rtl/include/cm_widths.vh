// Port widths as macros, because a port list cannot see the localparams of
// the module body. Each value must match its localparam in cm_defs.vh or
// cm_tlp.vh.
`ifndef CM_WIDTHS_VH
`define CM_WIDTHS_VH

// FUNCTIONS
`define CM_NFUNC 33
`define CM_FUNC_W 6
`define CM_RID_W 16
`define CM_ERR_TYPE_W 3

// SOURCES
`define CM_NSRC 4
`define CM_SRC_W 2
`define CM_SRC_ST_W 2
`define CM_NSLOT 4
`define CM_SLOT_W 2
`define CM_SEQ_W 8
`define CM_BLOCK_W 512
`define CM_NSTATS 4

// CONDITIONER
`define CM_DIGEST_W 256

// POOLS
`define CM_WORD_W 32
`define CM_LEVEL_W 10
`define CM_WEIGHT_W 4
`define CM_CAP_W 7
`define CM_POOL_AW 9
`define CM_POOL_BANKS 9
`define CM_BANK_AW 11
`define CM_TAKE_W 5
`define CM_JOB_W 20

// HELD READS
`define CM_HRT_LIMIT_W 4
`define CM_TIME_W 12
`define CM_RD_LEN_W 5
`define CM_TAG_W 10
`define CM_TC_W 3
`define CM_ATTR_W 3
`define CM_LA_W 7
`define CM_BC_W 12
`define CM_RR_W 56
`define CM_RI_W 62

// TLP BEATS AND CREDITS
`define CM_BEAT_W 128
`define CM_DW_W 32
`define CM_CRED_HDR_W 8
`define CM_CRED_DATA_W 12
`define CM_NEED_W 9
`define CM_SNAP_W 8
`define CM_TXA_PORTS 5
`define CM_TXA_PORT_W 3
`define CM_AQ_W 136

// REGISTER BUS
`define CM_RB_UNITS 8
`define CM_RB_DATA_W 64

`endif
