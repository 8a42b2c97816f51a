[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . cm_dseed.v dseed_limits.sv --top prove_dseed_limits
prep -top prove_dseed_limits
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_drbg_widths.vh
../../rtl/include/cm_drbg_defs.vh
../../rtl/drbg/cm_dseed.v
dseed_limits.sv
