+incdir+../../../rtl/include
+incdir+.
../../checkers/cm_atc_chk.sv
../../checkers/cm_formal_sva_atc.sv
../../models/cm_atc_model.sv
tb_atc.sv
