[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . cm_ctl_errq.v errq_kept.sv --top prove_errq_kept
prep -top prove_errq_kept
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/cm_widths.vh
../../rtl/include/cm_defs.vh
../../rtl/include/cm_tlp.vh
../../rtl/ctl/cm_ctl_errq.v
../checkers/cm_formal_ref.svh
../checkers/cm_formal_errq_ref.svh
errq_kept.sv
