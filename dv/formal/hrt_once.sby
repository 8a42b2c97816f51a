[options]
timeout 600
mode bmc
depth 9

[engines]
smtbmc yices

# The pool, the claims, the room checks, the deadlines, the word credits and
# word collection are left free, so the proof covers any order in which
# they let reads go.
[script]
read_slang -I . cm_fifo.v cm_hrt_entries.v cm_hrt_cpl.v cm_hrt_regs.v cm_hrt_exp.v cm_hrt.v hrt_once.sv --top prove_hrt_once
prep -top prove_hrt_once
flatten
cutpoint w:dut.avail w:dut.arr_room w:dut.arr_nonempty w:dut.u_entries.late w:dut.u_cpl.collected w:dut.u_cpl.credit_ok
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_defs.vh
../../rtl/include/cm_tlp.vh
../../rtl/include/cm_cpl.vh
../../rtl/include/cm_regs.vh
../../rtl/lib/cm_fifo.v
../../rtl/hrt/cm_hrt_entries.v
../../rtl/hrt/cm_hrt_cpl.v
../../rtl/hrt/cm_hrt_regs.v
../../rtl/hrt/cm_hrt_exp.v
../../rtl/hrt/cm_hrt.v
hrt_once.sv
