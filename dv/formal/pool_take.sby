[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . cm_pool_take.v pool_take.sv --top prove_pool_take
prep -top prove_pool_take
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_defs.vh
../../rtl/pool/cm_pool_take.v
pool_take.sv
