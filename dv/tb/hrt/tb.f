../../checkers/cm_fifo_chk.sv
../../checkers/cm_hrt_chk.sv
tb_hrt.sv
