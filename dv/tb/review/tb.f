+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
../../models/cm_top_if.sv
-F ../../checkers/units.f
tb_review.sv
