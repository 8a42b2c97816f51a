+define+CM_NETLIST
+incdir+../../../rtl/include
+incdir+../../models
+incdir+../top
+incdir+../common
../../models/cm_top_if.sv
../../models/cm_dv_pkg.sv
../top/tb_top.sv
tb_gl_reset.sv
