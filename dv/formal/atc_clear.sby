[options]
timeout 1500
mode bmc
depth 16
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_fifo.v cm_atc_rx.v cm_atc_regs.v cm_atc_look.v cm_atc_slots.v cm_atc_inval.v cm_atc.v atc_clear.sv --top prove_atc_clear
prep -top prove_atc_clear
flatten
cutpoint w:dut.u_inval.state_q w:dut.u_inval.sweep_func_q w:dut.u_inval.number_hold w:dut.u_slots.due_q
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
atc_clear.sv
