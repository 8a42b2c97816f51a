`ifndef CM_HEALTH_PATHS_SVH
`define CM_HEALTH_PATHS_SVH

// Forcing this bit of the first round stage corrupts every known-answer digest
`define CM_PATH_KAT_BREAK tb_top.u_cm_top.u_cnd.u_round.e_low_s1[0]

`endif
