[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I . cm_cnd_csa.v cm_cnd_round.v cm_cnd_sched.v cm_cnd_fin.v cm_cnd_ctx.v cm_cnd_pick.v cm_cnd_regs.v cm_cnd.v cnd_block0.sv --top prove_cnd_block0
prep -top prove_cnd_block0
flatten
cutpoint w:dut.kat_match_q w:dut.kat_state_q
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_sha256.vh
../../rtl/include/cm_regs.vh
../../rtl/include/cm_defs.vh
../../rtl/cnd/cm_cnd_csa.v
../../rtl/cnd/cm_cnd_round.v
../../rtl/cnd/cm_cnd_sched.v
../../rtl/cnd/cm_cnd_fin.v
../../rtl/cnd/cm_cnd_ctx.v
../../rtl/cnd/cm_cnd_pick.v
../../rtl/cnd/cm_cnd_regs.v
../../rtl/cnd/cm_cnd.v
cnd_block0.sv
