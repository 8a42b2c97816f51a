+incdir+include
sfe/cm_sfe_src.v
sfe/cm_sfe_regs.v
sfe/cm_sfe.v
