// Codes and sizes shared by the units of the CTR_DRBG engine.
`include "cm_drbg_widths.vh"

// INSTANCES
localparam CM_DRBG_NFUNC = `CM_DRBG_NFUNC;
localparam CM_DRBG_NINST = `CM_DRBG_NINST;
localparam CM_DRBG_KAT_INST = 33;
localparam CM_DRBG_INST_W = `CM_DRBG_INST_W;
localparam CM_DRBG_TAG_W = `CM_DRBG_TAG_W;
localparam CM_DRBG_COUNT_W = `CM_DRBG_COUNT_W;
localparam CM_DRBG_MAX_COUNT = 256;
localparam CM_DRBG_SLOT_W = `CM_DRBG_SLOT_W;
localparam CM_DRBG_HELD = 2;  // commands held per instance

// OPCODES
localparam CM_DRBG_OP_W = `CM_DRBG_OP_W;
localparam CM_DRBG_OP_INST = 3'd1;
localparam CM_DRBG_OP_RESEED = 3'd2;
localparam CM_DRBG_OP_GEN = 3'd3;
localparam CM_DRBG_OP_UNINST = 3'd4;

// FIRST BEAT FIELDS
localparam CM_DRBG_F_OP_LO = 0;
localparam CM_DRBG_F_INST_LO = 8;
localparam CM_DRBG_F_TAG_LO = 16;
localparam CM_DRBG_F_COUNT_LO = 32;
localparam CM_DRBG_F_PR = 48;
localparam CM_DRBG_F_STR = 49;
localparam CM_DRBG_STR_BEATS = 3;

// RESPONSE STATUS
localparam CM_DRBG_STATUS_W = `CM_DRBG_STATUS_W;
localparam CM_DRBG_ST_OK = 3'd0;
localparam CM_DRBG_ST_BUSY = 3'd1;
localparam CM_DRBG_ST_NOT_INST = 3'd2;
localparam CM_DRBG_ST_NO_ENTROPY = 3'd3;
localparam CM_DRBG_ST_ABORTED = 3'd4;
localparam CM_DRBG_ST_FAILED = 3'd5;
localparam CM_DRBG_ST_BAD = 3'd6;

// SEED STATUS
localparam CM_DRBG_SEED_ST_W = `CM_DRBG_SEED_ST_W;
localparam CM_DRBG_SEED_OK = 2'd0;
localparam CM_DRBG_SEED_EMPTY = 2'd1;
localparam CM_DRBG_SEED_UNHEALTHY = 2'd2;
localparam CM_DRBG_SEED_RESET = 2'd3;

// ERROR CAUSES
localparam CM_DRBG_ERR_W = `CM_DRBG_ERR_W;
localparam CM_DRBG_ERR_KAT = 2'd1;
localparam CM_DRBG_ERR_DED = 2'd2;

// INSTANCE STATES
localparam CM_DRBG_ISTATE_W = `CM_DRBG_ISTATE_W;
localparam CM_DRBG_IS_UNINST = 2'd0;
localparam CM_DRBG_IS_READY = 2'd1;
localparam CM_DRBG_IS_FAILED = 2'd2;

// DATA
localparam CM_DRBG_BLOCK_W = `CM_DRBG_BLOCK_W;
localparam CM_DRBG_KEY_W = `CM_DRBG_KEY_W;
localparam CM_DRBG_SEED_W = `CM_DRBG_SEED_W;
localparam CM_DRBG_CTR_W = `CM_DRBG_CTR_W;
localparam CM_DRBG_NBUF = `CM_DRBG_NBUF;
localparam CM_DRBG_BUF_W = `CM_DRBG_BUF_W;

// PIPELINE, FIFO AND STORES
localparam CM_DRBG_AES_LAT = 15;
localparam CM_DRBG_META_W = `CM_DRBG_META_W;
localparam CM_DRBG_FIFO_DEPTH = `CM_DRBG_FIFO_DEPTH;
localparam CM_DRBG_REFUSALS = 4;
localparam CM_DRBG_STR_ROWS = 256;
localparam CM_DRBG_STATE_ROWS = 64;
localparam CM_DRBG_STATE_WORDS = 6;  // 64-bit words of key and V
localparam CM_DRBG_STATE_CODE_W = 72;  // SECDED (72,64)

// REGISTERS
localparam CM_DRBG_REG_AW = `CM_DRBG_REG_AW;
localparam CM_DRBG_TIMEOUT_W = `CM_DRBG_TIMEOUT_W;
localparam CM_DRBG_R_CTRL = 10'h000;
localparam CM_DRBG_R_STATUS = 10'h004;
localparam CM_DRBG_R_INTERVAL_LO = 10'h008;
localparam CM_DRBG_R_INTERVAL_HI = 10'h00C;
localparam CM_DRBG_R_SEED_TIMEOUT = 10'h010;
localparam CM_DRBG_R_STATS = 10'h040;  // 16 statistics from here
localparam CM_DRBG_R_INST = 10'h100;  // INST_STATUS(i) at + 4i
localparam CM_DRBG_INTERVAL_RESET = 48'h0000_0001_0000;
localparam CM_DRBG_TIMEOUT_RESET = 16'd4096;

// Statistic numbers, in register order
localparam CM_DRBG_NSTATS = 16;
localparam CM_DRBG_S_CMDS = 0;
localparam CM_DRBG_S_RSP_OK = 1;
localparam CM_DRBG_S_RSP_BUSY = 2;
localparam CM_DRBG_S_RSP_NOT_INST = 3;
localparam CM_DRBG_S_RSP_NO_ENTROPY = 4;
localparam CM_DRBG_S_RSP_ABORTED = 5;
localparam CM_DRBG_S_RSP_FAILED = 6;
localparam CM_DRBG_S_RSP_BAD = 7;
localparam CM_DRBG_S_BLOCKS = 8;
localparam CM_DRBG_S_SEEDS_USED = 9;
localparam CM_DRBG_S_SEED_FAILS = 10;
localparam CM_DRBG_S_SEED_LATE = 11;
localparam CM_DRBG_S_ECC_SINGLE = 12;
localparam CM_DRBG_S_ECC_DOUBLE = 13;
localparam CM_DRBG_S_DROPPED = 14;
localparam CM_DRBG_S_FLRS = 15;

// SEQUENCER PHASES
localparam CM_DSEQ_PHASE_W = `CM_DSEQ_PHASE_W;
localparam CM_DSEQ_PH_IDLE = 3'd0;
localparam CM_DSEQ_PH_DECODE = 3'd1;  // started, descriptor on its way
localparam CM_DSEQ_PH_SEED = 3'd2;
localparam CM_DSEQ_PH_WAIT = 3'd3;  // a pass or status item waits for the loader
localparam CM_DSEQ_PH_LOAD = 3'd4;
localparam CM_DSEQ_PH_RUN = 3'd5;  // in a lane or in the pipeline

// SEQUENCER PASS KINDS
// Bit 2 set means lane O.
localparam CM_DSEQ_KIND_W = `CM_DSEQ_KIND_W;
localparam CM_DSEQ_PK_INST = 3'd0;
localparam CM_DSEQ_PK_RESEED = 3'd1;
localparam CM_DSEQ_PK_GRESEED = 3'd2;  // reseed ahead of a generate
localparam CM_DSEQ_PK_PRE = 3'd3;  // Update(A) ahead of a generate
localparam CM_DSEQ_PK_GEN = 3'd4;
localparam CM_DSEQ_PK_STATUS = 3'd5;

// PIPELINE ITEMS
localparam CM_DSEQ_ITEM_W = `CM_DSEQ_ITEM_W;
localparam CM_DSEQ_IT_OUT = 2'd0;
localparam CM_DSEQ_IT_UPD = 2'd1;
localparam CM_DSEQ_IT_STATUS = 2'd2;
localparam CM_DSEQ_IT_RAW = 2'd3;
localparam CM_DSEQ_INFLIGHT_W = 5;
localparam CM_DSEQ_CREDIT_W = `CM_DSEQ_CREDIT_W;
