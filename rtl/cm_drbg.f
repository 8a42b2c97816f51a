+incdir+include
lib/cm_rst_sync.v
lib/cm_fifo.v
lib/cm_ram_sp.v
lib/cm_secded72_enc.v
lib/cm_secded72_dec.v
-F drbg/dcmd.f
-F drbg/dseq.f
-F drbg/daes.f
-F drbg/dstate.f
-F drbg/dseed.f
-F drbg/drsp.f
-F drbg/dkat.f
drbg/cm_drbg.v
