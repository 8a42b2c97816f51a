[options]
timeout 600
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . cm_drsp_fifo.v cm_drsp.v drsp_whole.sv --top prove_drsp_whole
prep -top prove_drsp_whole
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_drbg_widths.vh
../../rtl/include/cm_drbg_defs.vh
../../rtl/drbg/cm_drsp_fifo.v
../../rtl/drbg/cm_drsp.v
drsp_whole.sv
