../../../rtl/sim/fakeram7_2048x39.v
../../checkers/cm_pool_chk.sv
tb_pool.sv
