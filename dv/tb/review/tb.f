+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
../../models/cm_top_if.sv
tb_review.sv
