../../checkers/cm_cnd_chk.sv
../../checkers/cm_formal_sva_cnd.sv
tb_cnd.sv
