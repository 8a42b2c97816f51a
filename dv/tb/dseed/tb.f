+incdir+../../../rtl/include
-F ../../../rtl/drbg/dseed.f
../../checkers/cm_dseed_chk.sv
tb_dseed.sv
