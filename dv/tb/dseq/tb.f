+incdir+../../../rtl/include
../../checkers/cm_dseq_chk.sv
tb_dseq.sv
