../../checkers/cm_cnd_chk.sv
tb_cnd.sv
