+incdir+include
dma/cm_dma_pick.v
dma/cm_dma_regs.v
dma/cm_dma_ring.v
dma/cm_dma_stage.v
dma/cm_dma_out.v
dma/cm_dma.v
