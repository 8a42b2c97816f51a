+incdir+../../../rtl/include
../../checkers/cm_daes_chk.sv
tb_daes.sv
