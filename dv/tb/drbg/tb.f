+incdir+../../../rtl/include
+incdir+../../models
+incdir+.
../../models/cm_drbg_if.sv
../../models/cm_drbg_model.sv
../../models/cm_drbg_seed_src.sv
-F ../../checkers/drbg.f
tb_drbg.sv
