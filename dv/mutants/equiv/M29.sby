[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# A port of either unit left open by the wrapper fails the read.
read_slang -I gold/include gold/lib/cm_fifo.v gold/ctl/cm_ctl_rid.v gold/ctl/cm_ctl_flr.v gold/ctl/cm_ctl_errq.v gold/ctl/cm_ctl.v gold/msix/cm_msix.v cm_ctl_msix.sv --top cm_ctl_msix -Werror=unconnected-port
prep -top cm_ctl_msix
flatten
memory_map
# Out-of-range reads and other undefined bits resolve to zero in both copies
# alike, as they would in two netlists synthesized the same way.
techmap t:$shiftx
setundef -zero
opt_clean
rename cm_ctl_msix gold
design -stash gold
read_slang -I gate/include gate/lib/cm_fifo.v gate/ctl/cm_ctl_rid.v gate/ctl/cm_ctl_flr.v gate/ctl/cm_ctl_errq.v gate/ctl/cm_ctl.v gate/msix/cm_msix.v cm_ctl_msix.sv --top cm_ctl_msix -Werror=unconnected-port
prep -top cm_ctl_msix
flatten
memory_map
techmap t:$shiftx
setundef -zero
opt_clean
rename cm_ctl_msix gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every register but msix_flr_done is compared with the outputs, and
# msix_flr_done is brought out of both copies on its own.
expose -dff -shared gold/* gate/* %u w:*msix_flr_done %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.msix_flr_done miter/w:gate.msix_flr_done
# The top checks the mutated register in every cycle out of reset whose last
# edge was not in reset.
cd miter
rename gold.msix_flr_done mutated_gold
rename gate.msix_flr_done mutated_gate
cd
read_verilog -formal prove_reset.v
chparam -set W 33 prove_reset
prep -top prove_reset
flatten
setundef -anyseq

[files]
gold
gate
cm_ctl_msix.sv
prove_reset.v
