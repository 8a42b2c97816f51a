[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I . cm_txa_pmux.v pmux_whole.sv --top prove_pmux_whole
prep -top prove_pmux_whole
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/txa/cm_txa_pmux.v
pmux_whole.sv
