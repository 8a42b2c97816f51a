../../models/cm_noise_src.sv
../../checkers/cm_sfe_chk.sv
tb_sfe.sv
