`ifndef CM_TOP_PATHS_SVH
`define CM_TOP_PATHS_SVH

// Fault-injection paths. One whose instance is not known yet names a
// placeholder, so a test that uses it fails to elaborate.

// POOL SRAM
`ifndef CM_PATH_POOL_BANK
`define CM_PATH_POOL_BANK(bank) tb_top.u_cm_top.u_pool.u_sram.g_bank[bank].u_ram.u_macro
`endif

`ifndef CM_PATH_POOL_WORD
`define CM_PATH_POOL_WORD(bank, addr) `CM_PATH_POOL_BANK(bank).mem[addr]
`endif

// CONDITIONER KNOWN-ANSWER TEST
`ifndef CM_PATH_CND_KAT_DIGEST
`define CM_PATH_CND_KAT_DIGEST tb_top.u_cm_top.CM_PATH_CND_KAT_DIGEST_NOT_SET
`endif

`endif
