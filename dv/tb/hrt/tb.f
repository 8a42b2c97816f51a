../../checkers/cm_fifo_chk.sv
../../checkers/cm_hrt_chk.sv
../../checkers/cm_formal_hrt_sva.sv
tb_hrt.sv
