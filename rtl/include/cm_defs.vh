// Sizes and limits shared by every unit.
`include "cm_widths.vh"

// FUNCTIONS
localparam CM_NFUNC = `CM_NFUNC;  // PF is function 0, VFs are 1 to 32
localparam CM_NVF = `CM_NVF;
localparam CM_FUNC_W = `CM_FUNC_W;
localparam CM_RID_W = `CM_RID_W;

// SOURCES AND CONDITIONER
localparam CM_NSRC = `CM_NSRC;
localparam CM_SRC_W = `CM_SRC_W;
localparam CM_SLOT_W = `CM_SLOT_W;  // window tag slots per source
localparam CM_NSLOT = `CM_NSLOT;
localparam CM_BLOCK_W = `CM_BLOCK_W;
localparam CM_WINDOW_SAMPLES = 1024;
localparam CM_STARTUP_SAMPLES = 4096;
localparam CM_SEQ_W = `CM_SEQ_W;
localparam CM_DIGEST_W = `CM_DIGEST_W;
localparam CM_DIGEST_WORDS = 8;

localparam CM_SRC_ST_W = `CM_SRC_ST_W;
localparam CM_SRC_STARTUP = 2'd0;
localparam CM_SRC_HEALTHY = 2'd1;
localparam CM_SRC_DEGRADED = 2'd2;
localparam CM_SRC_FAILED = 2'd3;

// Counters of one source, in SRC_STATS order
localparam CM_NSTATS = `CM_NSTATS;
localparam CM_STAT_SAMPLES = 0;
localparam CM_STAT_FAILS = 1;
localparam CM_STAT_DROPS = 2;
localparam CM_STAT_QUARS = 3;

// POOLS
localparam CM_WORD_W = `CM_WORD_W;
localparam CM_ECC_W = 39;  // SECDED (39,32)
localparam CM_POOL_WORDS = 512;
localparam CM_POOL_AW = `CM_POOL_AW;
localparam CM_LEVEL_W = `CM_LEVEL_W;  // 0 to 512 words
localparam CM_POOL_BANKS = `CM_POOL_BANKS;  // function f lives in bank f/4
localparam CM_BANK_FUNCS = 4;
localparam CM_BANK_DEPTH = 2048;
localparam CM_BANK_AW = `CM_BANK_AW;
localparam CM_DMA_GRANT_WORDS = 16;
localparam CM_TAKE_W = `CM_TAKE_W;  // words of one take, up to 16
localparam CM_JOB_W = `CM_JOB_W;  // {func, start address, words}
localparam CM_ACTIVE_CYCLES = 512;

localparam CM_WEIGHT_W = `CM_WEIGHT_W;
localparam CM_WEIGHT_MIN = 1;
localparam CM_WEIGHT_MAX = 8;
localparam CM_WEIGHT_DEF = 8;
localparam CM_QUANTUM_UNIT = 4;  // bytes per weight unit per round
localparam CM_BLOCK_BYTES = 32;
localparam CM_CAP_W = `CM_CAP_W;
localparam CM_CAP_MIN = 2;  // blocks
localparam CM_CAP_MIN_RING = 4;  // blocks, with an enabled ring
localparam CM_CAP_MAX = 64;
localparam CM_CAP_DEF = 64;

// SEED PORT
localparam CM_SEED_ST_W = `CM_SEED_ST_W;
localparam CM_SEED_OK = 2'd0;
localparam CM_SEED_EMPTY = 2'd1;
localparam CM_SEED_UNHEALTHY = 2'd2;
localparam CM_SEED_RESET = 2'd3;
localparam CM_SEED_TAKE_WORDS = 16;  // words a seed takes from its pool
localparam CM_SEED_WORDS = 12;  // the seed, the rest of the take is discarded
localparam CM_SEED_DEADLINE = 1536;
localparam CM_SEED_AGE_W = 11;

// HELD-READ TRACKER
localparam CM_HRT_ENTRIES = 32;
localparam CM_HRT_IDX_W = 5;
localparam CM_HRT_LIMIT_W = `CM_HRT_LIMIT_W;
localparam CM_HRT_LIMIT_MIN = 1;
localparam CM_HRT_LIMIT_MAX = 8;
localparam CM_HRT_LIMIT_DEF = 2;
localparam CM_HRT_DEADLINE = 1536;
localparam CM_TIME_W = `CM_TIME_W;  // arrival stamps, wrap at 4,096 cycles
localparam CM_RD_MAX_DW = 16;
localparam CM_RD_LEN_W = `CM_RD_LEN_W;

// Read record: the completion fields of one held read, {rid, tag, tc, attr,
// la, bc, len} with len in the low bits
localparam CM_TAG_W = `CM_TAG_W;
localparam CM_TC_W = `CM_TC_W;
localparam CM_ATTR_W = `CM_ATTR_W;
localparam CM_LA_W = `CM_LA_W;
localparam CM_BC_W = `CM_BC_W;
localparam CM_RR_LEN_LO = 0;
localparam CM_RR_BC_LO = CM_RR_LEN_LO + CM_RD_LEN_W;
localparam CM_RR_LA_LO = CM_RR_BC_LO + CM_BC_W;
localparam CM_RR_ATTR_LO = CM_RR_LA_LO + CM_LA_W;
localparam CM_RR_TC_LO = CM_RR_ATTR_LO + CM_ATTR_W;
localparam CM_RR_TAG_LO = CM_RR_TC_LO + CM_TC_W;
localparam CM_RR_RID_LO = CM_RR_TAG_LO + CM_TAG_W;
localparam CM_RR_W = `CM_RR_W;
localparam CM_RI_FUNC_LO = CM_RR_W;  // read info: {func, read record}
localparam CM_RI_W = `CM_RI_W;

// FUNCTION CONTROL
localparam CM_ERRQ_DEPTH = 4;
localparam CM_ERR_TYPE_W = `CM_ERR_TYPE_W;
localparam CM_NERR_TYPES = 7;

// DMA RING ENGINE
localparam CM_RING_K_MIN = 6;
localparam CM_RING_K_MAX = 14;
localparam CM_RING_K_W = `CM_RING_K_W;
localparam CM_RING_IDX_W = `CM_RING_IDX_W;
localparam CM_RING_THRESH_W = `CM_RING_THRESH_W;
localparam CM_ENTRY_BYTES = `CM_ENTRY_BYTES;
localparam CM_WB_ENTRIES = 8;  // entries between write-backs at most
localparam CM_WSEQ_W = `CM_WSEQ_W;  // write numbers
localparam CM_PAGE_W = `CM_PAGE_W;  // IOVA and host page, address bits 63:12
localparam CM_PAGE_ENTRIES = 64;  // ring entries per 4 KiB page

// TRANSLATION CACHE
localparam CM_ATC_ENTRIES = 64;
localparam CM_ATC_IDX_W = 6;
localparam CM_ATC_SLOTS = 8;
localparam CM_ATC_SLOT_W = 3;
localparam CM_ATC_GEN_W = 5;
localparam CM_ATC_TIMEOUT_W = 20;
localparam CM_ATC_TIMEOUT_MIN = 1024;
localparam CM_ATC_TIMEOUT_DEF = 32768;
localparam CM_INVQ_DEPTH = 4;
localparam CM_NITAG = 32;

// MSI-X
localparam CM_MSIX_VECS = 2;
localparam CM_VEC_HEALTH = 0;  // PF
localparam CM_VEC_ERROR = 1;  // PF
localparam CM_VEC_THRESH = 0;  // VF
localparam CM_VEC_RING_ERR = 1;  // VF

