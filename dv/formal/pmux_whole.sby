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
../../rtl/include/cm_tlp.vh
../../rtl/include/cm_widths.vh
../../rtl/txa/cm_txa_pmux.v
pmux_whole.sv
