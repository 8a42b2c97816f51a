+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
+incdir+../common
../../models/cm_top_if.sv
-F ../../checkers/units.f
tb_review.sv
