+incdir+include
lib/cm_fifo.v
atc/cm_atc_rx.v
atc/cm_atc_regs.v
atc/cm_atc_look.v
atc/cm_atc_slots.v
atc/cm_atc_inval.v
atc/cm_atc.v
