+incdir+include
lib/cm_fifo.v
lib/cm_secded_enc.v
lib/cm_secded_dec.v
lib/cm_ram_sp.v
pool/cm_pool_regs.v
pool/cm_pool_take.v
pool/cm_pool_drr.v
pool/cm_pool_zero.v
pool/cm_pool_sram.v
pool/cm_pool_seed.v
pool/cm_pool.v
