+incdir+../../../rtl/include
../../../rtl/lib/cm_ram_sp.v
../../../rtl/lib/cm_secded72_enc.v
../../../rtl/lib/cm_secded72_dec.v
-F ../../../rtl/drbg/dstate.f
../../../rtl/sim/fakeram7_64x256.v
../../checkers/cm_dstate_chk.sv
tb_dstate.sv
