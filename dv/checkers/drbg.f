+incdir+.
cm_drbg_chk.sv
