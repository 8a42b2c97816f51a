// Port widths of the CTR_DRBG engine, as macros for ANSI port lists.
`ifndef CM_DRBG_WIDTHS_VH
`define CM_DRBG_WIDTHS_VH

// INSTANCES
`define CM_DRBG_NFUNC 33  // instances seen at the ports
`define CM_DRBG_NINST 34  // plus the self-test instance
`define CM_DRBG_INST_W 6
`define CM_DRBG_TAG_W 8
`define CM_DRBG_COUNT_W 9
`define CM_DRBG_OP_W 3
`define CM_DRBG_STATUS_W 3
`define CM_DRBG_SEED_ST_W 2
`define CM_DRBG_ERR_W 2
`define CM_DRBG_SLOT_W 7  // string slot, 2 * instance + which
`define CM_DRBG_ISTATE_W 2

// DATA
`define CM_DRBG_BLOCK_W 128
`define CM_DRBG_KEY_W 256
`define CM_DRBG_SEED_W 384
`define CM_DRBG_CTR_W 48
`define CM_DRBG_NBUF 4
`define CM_DRBG_BUF_W 2

// PIPELINE AND QUEUES
`define CM_DRBG_META_W 154  // sequencer meta word
`define CM_DRBG_FIFO_DEPTH 32

// SEQUENCER
`define CM_DSEQ_PHASE_W 3
`define CM_DSEQ_KIND_W 3
`define CM_DSEQ_ITEM_W 2
`define CM_DSEQ_CREDIT_W 6

// REGISTER PORT
`define CM_DRBG_REG_AW 10
`define CM_DRBG_TIMEOUT_W 16

`endif
