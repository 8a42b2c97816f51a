+incdir+../../../rtl/include
+incdir+.
../../checkers/cm_atc_chk.sv
../../models/cm_atc_model.sv
tb_atc.sv
