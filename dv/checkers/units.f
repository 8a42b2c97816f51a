+incdir+.
cm_fifo_chk.sv
cm_sfe_chk.sv
cm_cnd_chk.sv
cm_pool_chk.sv
cm_hrt_chk.sv
cm_rxd_chk.sv
cm_ctl_chk.sv
cm_txa_chk.sv
cm_dma_chk.sv
cm_msix_chk.sv
cm_atc_chk.sv
cm_flr_cover.sv
cm_cover.sv
cm_formal_sva.sv
cm_formal_hrt_sva.sv
cm_formal_sva_atc.sv
cm_formal_sva_cnd.sv
