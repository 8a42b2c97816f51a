+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
../../models/cm_top_if.sv
../../models/cm_dv_pkg.sv
../top/tb_top.sv
tb_gl_reset.sv
