+incdir+../../../rtl/include
../../checkers/cm_daes_chk.sv
../../checkers/cm_dkat_chk.sv
tb_dkat.sv
