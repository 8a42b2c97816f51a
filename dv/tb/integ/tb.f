+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
+incdir+../common
+incdir+../drbg
+incdir+.
../../models/cm_top_if.sv
../../models/cm_dv_pkg.sv
../../models/cm_drbg_if.sv
../../models/cm_drbg_model.sv
../../checkers/cm_top_chk.sv
-F ../../checkers/units.f
-F ../../checkers/drbg.f
integ_engine.sv
tb_integ.sv
