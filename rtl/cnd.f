+incdir+include
cnd/cm_cnd_csa.v
cnd/cm_cnd_round.v
cnd/cm_cnd_sched.v
cnd/cm_cnd_fin.v
cnd/cm_cnd_ctx.v
cnd/cm_cnd_pick.v
cnd/cm_cnd_regs.v
cnd/cm_cnd.v
