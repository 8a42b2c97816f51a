+incdir+include
lib/cm_fifo.v
hrt/cm_hrt_entries.v
hrt/cm_hrt_cpl.v
hrt/cm_hrt_regs.v
hrt/cm_hrt_exp.v
hrt/cm_hrt.v
