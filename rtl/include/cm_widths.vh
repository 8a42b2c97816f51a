// Port widths as macros, because a port list cannot see the localparams of
// the module body. The localparams of the same names are defined from these.
`ifndef CM_WIDTHS_VH
`define CM_WIDTHS_VH

// FUNCTIONS
`define CM_NFUNC 33
`define CM_NVF 32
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
`define CM_JOB_W (`CM_FUNC_W + `CM_POOL_AW + `CM_TAKE_W)

// SEED PORT
`define CM_SEED_ST_W 2

// HELD READS
`define CM_HRT_LIMIT_W 4
`define CM_TIME_W 12
`define CM_RD_LEN_W 5
`define CM_TAG_W 10
`define CM_TC_W 3
`define CM_ATTR_W 3
`define CM_LA_W 7
`define CM_BC_W 12
`define CM_RR_W (`CM_RD_LEN_W + `CM_BC_W + `CM_LA_W + `CM_ATTR_W + `CM_TC_W + `CM_TAG_W + `CM_RID_W)
`define CM_RI_W (`CM_RR_W + `CM_FUNC_W)

// TLP BEATS AND CREDITS
`define CM_BEAT_W 128
`define CM_DW_W 32
`define CM_CRED_HDR_W 8
`define CM_CRED_DATA_W 12
`define CM_NEED_W 9
`define CM_SNAP_W 8
`define CM_TXA_PORTS 5
`define CM_TXA_PORT_W 3
`define CM_AQ_W (`CM_BEAT_W + `CM_FUNC_W + 2)  // beat, function, eop, sop

// DMA RING ENGINE
`define CM_RING_K_W 4
`define CM_RING_IDX_W 14
`define CM_RING_THRESH_W 15
`define CM_ENTRY_BYTES 64
`define CM_WSEQ_W 8
`define CM_PAGE_W 52
`define CM_DMA_RINGS `CM_NVF
`define CM_DMA_RING_W 5
`define CM_DMA_LINE_LO 6
`define CM_DMA_WB_LO 3
`define CM_DMA_LINE_W (64 - `CM_DMA_LINE_LO)
`define CM_DMA_WB_ADDR_W (64 - `CM_DMA_WB_LO)
`define CM_DMA_CAUSE_W 3
`define CM_DMA_STATUS_W 5
`define CM_DMA_AT_W 2
`define CM_DMA_BUFS 2
`define CM_DMA_ENTRY_W (`CM_ENTRY_BYTES * 8)
`define CM_DMA_LK_KIND_W 2

// REGISTER BUS
`define CM_RB_UNITS 8
`define CM_RB_DATA_W 64

`endif
