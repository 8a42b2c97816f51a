+incdir+.
cm_drbg_chk.sv
cm_dcmd_chk.sv
cm_drsp_chk.sv
cm_dseq_chk.sv
cm_daes_chk.sv
cm_dstate_chk.sv
cm_dseed_chk.sv
cm_dkat_chk.sv
cm_formal_sva_drbg.sv
