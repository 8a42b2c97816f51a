// Register map: byte offsets inside a function's BAR0.
`include "cm_widths.vh"

// BAR REGIONS
localparam CM_PF_BAR_AW = 16;  // 64 KiB
localparam CM_VF_BAR_AW = 14;  // 16 KiB
localparam CM_RB_AW = 16;
localparam CM_RB_UNITS = `CM_RB_UNITS;  // units that answer on the register bus
localparam CM_RB_DATA_W = `CM_RB_DATA_W;  // payload of one access, up to 2 DW
localparam CM_REGION_REGS = 16'h0000;
localparam CM_REGION_WINDOW = 16'h1000;
localparam CM_REGION_MSIX = 16'h2000;
localparam CM_REGION_PBA = 16'h3000;
localparam CM_REGION_GLOBAL = 16'h4000;  // PF only, up to 0xFFFF
localparam CM_REGION_SIZE = 16'h1000;

// FUNCTION PAGE (every function)
localparam CM_FN_ID = 16'h0000;  // ctl
localparam CM_FN_LEVEL = 16'h0004;  // pool
localparam CM_FN_DED = 16'h0008;  // pool
localparam CM_FN_WORDS = 16'h000C;  // pool
localparam CM_FN_HEALTH = 16'h0010;  // sfe
localparam CM_FN_READS = 16'h0014;  // hrt
localparam CM_FN_BUSY = 16'h0018;  // hrt
localparam CM_FN_HELD = 16'h001C;  // hrt
localparam CM_FN_MSGS = 16'h0020;  // msix
localparam CM_FN_SEEDS = 16'h0028;  // pool

// RING (VFs, dma)
localparam CM_RING_BASE_LO = 16'h0100;
localparam CM_RING_BASE_HI = 16'h0104;
localparam CM_RING_SIZE = 16'h0108;
localparam CM_RING_CTRL = 16'h010C;
localparam CM_RING_CONS = 16'h0110;  // doorbell
localparam CM_RING_PROD = 16'h0114;
localparam CM_RING_WB_LO = 16'h0118;
localparam CM_RING_WB_HI = 16'h011C;
localparam CM_RING_THRESH = 16'h0120;
localparam CM_RING_STATUS = 16'h0124;
localparam CM_RING_FAULT_LO = 16'h0128;
localparam CM_RING_FAULT_HI = 16'h012C;
localparam CM_RING_ENTRIES = 16'h0130;
localparam CM_RING_WBS = 16'h0134;
localparam CM_RING_MSGS = 16'h0138;
localparam CM_RING_DISCARDS = 16'h013C;
localparam CM_RING_SHUTDOWNS = 16'h0140;

// MSI-X (every function)
localparam CM_MSIX_ENTRY_BYTES = 16'h0010;
localparam CM_MSIX_ADDR_LO = 16'h0000;  // inside an entry
localparam CM_MSIX_ADDR_HI = 16'h0004;
localparam CM_MSIX_DATA = 16'h0008;
localparam CM_MSIX_CTRL = 16'h000C;
localparam CM_PBA_LO = 16'h3000;
localparam CM_PBA_HI = 16'h3004;

// PF GLOBAL: FUNCTION CONTROL
localparam CM_GLB_ID = 16'h4000;
localparam CM_GLB_ERR_SENT = 16'h4004;
localparam CM_GLB_ERR_OVF = 16'h4008;
localparam CM_GLB_VF = 16'h400C;
localparam CM_GLB_ID_VALUE = 32'h434D_4550;  // "CMEP"

// PF GLOBAL: SOURCE FRONT END
localparam CM_SRC_CTRL = 16'h4400;
localparam CM_SRC_STATE = 16'h4404;
localparam CM_SRC_EVENT = 16'h4408;
localparam CM_SRC_STATS = 16'h4410;  // + 16 per source
localparam CM_SRC_SAMPLES = 16'h0000;  // offsets inside one source's stats
localparam CM_SRC_FAILS = 16'h0004;
localparam CM_SRC_DROPS = 16'h0008;
localparam CM_SRC_QUARS = 16'h000C;

// PF GLOBAL: CONDITIONER
localparam CM_CND_CTRL = 16'h4500;
localparam CM_CND_STATUS = 16'h4504;
localparam CM_CND_DIGESTS = 16'h4508;
localparam CM_CND_QDROPS = 16'h450C;

// PF GLOBAL: POOL MANAGER
localparam CM_POOL_ZERO = 16'h4600;
localparam CM_POOL_SEC = 16'h4604;
localparam CM_POOL_DED = 16'h4608;
localparam CM_POOL_CFG = 16'h4700;  // + 4 per function

// PF GLOBAL: HELD-READ TRACKER
localparam CM_HRT_CFG = 16'h4800;  // + 4 per function
localparam CM_HRT_BUSY = 16'h4900;
localparam CM_HRT_EXPIRED = 16'h4904;

// PF GLOBAL: TRANSLATION CACHE
localparam CM_ATC_TIMEOUT = 16'h4A00;
localparam CM_ATC_REQS = 16'h4A04;
localparam CM_ATC_MISSES = 16'h4A08;
localparam CM_ATC_FAULTS = 16'h4A0C;
localparam CM_ATC_INVALS = 16'h4A10;
localparam CM_ATC_UNEXP = 16'h4A14;
localparam CM_ATC_SWEEPS = 16'h4A18;

// FIELDS
localparam CM_POOL_ZERO_FUNC_LO = 0;  // 6 bits
localparam CM_POOL_ZERO_ALL = 8;
localparam CM_POOL_ZERO_GO = 9;
localparam CM_POOL_ZERO_BUSY = 16;
localparam CM_POOL_CFG_WEIGHT_LO = 0;  // 4 bits
localparam CM_POOL_CFG_CAP_LO = 8;  // 7 bits
localparam CM_CND_CTRL_KAT_RUN = 0;
localparam CM_CND_ST_KAT_BUSY = 0;
localparam CM_CND_ST_KAT_PASS = 1;
localparam CM_CND_ST_KAT_FAIL = 2;
localparam CM_CND_ST_ENABLED = 3;
localparam CM_GLB_VF_NUM_LO = 0;  // 6 bits
localparam CM_GLB_VF_ENABLE = 8;
localparam CM_GLB_VF_FLR_BUSY = 9;
localparam CM_RING_CTRL_ENABLE = 0;
localparam CM_RING_ST_RUNNING = 0;
localparam CM_RING_ST_CAUSE_LO = 1;  // 3 bits
localparam CM_RING_ST_XLAT_WAIT = 4;
localparam CM_MSIX_CTRL_MASK = 0;

// RING SHUTDOWN CAUSES
localparam CM_CAUSE_NONE = 3'd0;
localparam CM_CAUSE_DOORBELL = 3'd1;
localparam CM_CAUSE_BASE = 3'd2;
localparam CM_CAUSE_SIZE = 3'd3;
localparam CM_CAUSE_XLAT_W = 3'd4;
localparam CM_CAUSE_XLAT_UR = 3'd5;
localparam CM_CAUSE_XLAT_CA = 3'd6;
localparam CM_CAUSE_XLAT_TIMEOUT = 3'd7;  // also two faults of different kinds
