`ifndef CM_TOP_PATHS_SVH
`define CM_TOP_PATHS_SVH

// Fault-injection paths into the pool SRAM banks
`define CM_PATH_POOL_BANK(bank) tb_top.u_cm_top.u_pool.u_sram.g_bank[bank].u_ram.g_macro.u_macro
`define CM_PATH_POOL_WORD(bank, addr) `CM_PATH_POOL_BANK(bank).mem[addr]

`endif
