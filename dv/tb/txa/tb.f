../../checkers/cm_fifo_chk.sv
../../checkers/cm_txa_chk.sv
tb_txa.sv
