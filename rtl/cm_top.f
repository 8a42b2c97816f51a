+incdir+include
lib/cm_rst_sync.v
lib/cm_fifo.v
lib/cm_secded_enc.v
lib/cm_secded_dec.v
lib/cm_ram_sp.v
sfe/cm_sfe_src.v
sfe/cm_sfe_regs.v
sfe/cm_sfe.v
cnd/cm_cnd_csa.v
cnd/cm_cnd_round.v
cnd/cm_cnd_sched.v
cnd/cm_cnd_fin.v
cnd/cm_cnd_ctx.v
cnd/cm_cnd_pick.v
cnd/cm_cnd_regs.v
cnd/cm_cnd.v
pool/cm_pool_regs.v
pool/cm_pool_take.v
pool/cm_pool_drr.v
pool/cm_pool_zero.v
pool/cm_pool_sram.v
pool/cm_pool_seed.v
pool/cm_pool.v
hrt/cm_hrt_entries.v
hrt/cm_hrt_cpl.v
hrt/cm_hrt_regs.v
hrt/cm_hrt_exp.v
hrt/cm_hrt.v
rxd/cm_rxd_parse.v
rxd/cm_rxd_atcq.v
rxd/cm_rxd_check.v
rxd/cm_rxd_rb.v
rxd/cm_rxd_np.v
rxd/cm_rxd.v
ctl/cm_ctl_rid.v
ctl/cm_ctl_flr.v
ctl/cm_ctl_errq.v
ctl/cm_ctl.v
dma/cm_dma_pick.v
dma/cm_dma_regs.v
dma/cm_dma_ring.v
dma/cm_dma_stage.v
dma/cm_dma_out.v
dma/cm_dma.v
msix/cm_msix.v
atc/cm_atc_rx.v
atc/cm_atc_regs.v
atc/cm_atc_look.v
atc/cm_atc_slots.v
atc/cm_atc_inval.v
atc/cm_atc.v
txa/cm_txa_hdr.v
txa/cm_txa_port.v
txa/cm_txa_cred.v
txa/cm_txa_arb.v
txa/cm_txa_pmux.v
txa/cm_txa.v
top/cm_top.v
