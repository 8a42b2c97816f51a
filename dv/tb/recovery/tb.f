+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
+incdir+../common
+incdir+.
../../models/cm_top_if.sv
../../models/cm_dv_pkg.sv
../../checkers/cm_top_chk.sv
-F ../../checkers/units.f
tb_recovery.sv
