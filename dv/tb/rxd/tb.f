../../checkers/cm_fifo_chk.sv
../../checkers/cm_rxd_chk.sv
../../checkers/cm_ctl_chk.sv
tb_rxd.sv
