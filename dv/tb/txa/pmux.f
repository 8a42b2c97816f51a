tb_txa_pmux.sv
