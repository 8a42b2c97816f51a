cm_dcmd_parse.v
cm_dcmd_queue.v
cm_dcmd_regs.v
cm_dcmd.v
