[options]
timeout 600
mode bmc
depth 15

[engines]
abc bmc3

[script]
read_slang -I . cm_fifo.v cm_txa_hdr.v cm_txa_port.v cm_txa_cred.v cm_txa_arb.v cm_txa_pmux.v cm_txa.v txa_order.sv --top prove_txa_order
prep -top prove_txa_order
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_defs.vh
../../rtl/include/cm_tlp.vh
../../rtl/lib/cm_fifo.v
../../rtl/txa/cm_txa_hdr.v
../../rtl/txa/cm_txa_port.v
../../rtl/txa/cm_txa_cred.v
../../rtl/txa/cm_txa_arb.v
../../rtl/txa/cm_txa_pmux.v
../../rtl/txa/cm_txa.v
txa_order.sv
