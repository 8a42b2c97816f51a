[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I . cm_txa_arb.v arb_fair.sv --top prove_arb_fair
prep -top prove_arb_fair
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_tlp.vh
../../rtl/include/cm_widths.vh
../../rtl/txa/cm_txa_arb.v
../checkers/cm_formal_ref.svh
arb_fair.sv
