[options]
mode bmc
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I gold/include gold/lib/cm_fifo.v gold/ctl/cm_ctl_rid.v gold/ctl/cm_ctl_flr.v gold/ctl/cm_ctl_errq.v gold/ctl/cm_ctl.v gold/msix/cm_msix.v cm_ctl_msix.sv --top cm_ctl_msix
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
read_slang -I gate/include gate/lib/cm_fifo.v gate/ctl/cm_ctl_rid.v gate/ctl/cm_ctl_flr.v gate/ctl/cm_ctl_errq.v gate/ctl/cm_ctl.v gate/msix/cm_msix.v cm_ctl_msix.sv --top cm_ctl_msix
prep -top cm_ctl_msix
flatten
memory_map
# Out-of-range reads and other undefined bits resolve to zero in both copies
# alike, as they would in two netlists synthesized the same way.
techmap t:$shiftx
setundef -zero
opt_clean
rename cm_ctl_msix gate
design -stash gate
design -copy-from gold -as gold_ports gold
design -copy-from gate -as gate_ports gate
design -copy-from gold -as gold_state gold
design -copy-from gate -as gate_state gate
design -copy-from gold -as gold_flr gold
design -copy-from gate -as gate_flr gate
expose -dff -shared gold_state/* gate_state/* %u w:*msix_flr_done %d
expose -shared gold_flr/w:*msix_flr_done gate_flr/w:*msix_flr_done
miter -equiv -flatten gold_ports gate_ports miter_ports
miter -equiv -flatten gold_state gate_state miter_state
miter -equiv -flatten gold_flr gate_flr miter_flr
read_verilog -formal M29.v
prep -top prove_M29
setundef -anyseq

[files]
gold
gate
cm_ctl_msix.sv
M29.v
