[options]
timeout 600
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_fifo.v cm_atc_rx.v cm_atc_regs.v cm_atc_look.v cm_atc_slots.v cm_atc_inval.v cm_atc.v atc_drain.sv --top prove_atc_drain
prep -top prove_atc_drain
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_defs.vh
../../rtl/include/cm_tlp.vh
../../rtl/include/cm_regs.vh
../../rtl/lib/cm_fifo.v
../../rtl/atc/cm_atc_rx.v
../../rtl/atc/cm_atc_regs.v
../../rtl/atc/cm_atc_look.v
../../rtl/atc/cm_atc_slots.v
../../rtl/atc/cm_atc_inval.v
../../rtl/atc/cm_atc.v
atc_cache.svh
atc_drain.sv
