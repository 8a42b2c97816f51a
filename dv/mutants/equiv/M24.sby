[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/lib/cm_fifo.v gold/atc/cm_atc_rx.v gold/atc/cm_atc_regs.v gold/atc/cm_atc_look.v gold/atc/cm_atc_slots.v gold/atc/cm_atc_inval.v gold/atc/cm_atc.v
prep -top cm_atc
flatten
memory_map
opt_clean
rename cm_atc gold
design -stash gold
read_verilog -I gate/include gate/lib/cm_fifo.v gate/atc/cm_atc_rx.v gate/atc/cm_atc_regs.v gate/atc/cm_atc_look.v gate/atc/cm_atc_slots.v gate/atc/cm_atc_inval.v gate/atc/cm_atc.v
prep -top cm_atc
flatten
memory_map
opt_clean
rename cm_atc gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# The mutant changes the page of a whole-function sweep, whose mask covers
# every page bit, so only registers and outputs are compared, never the
# clear bus itself.
expose -dff -shared gold gate
miter -equiv -flatten gold gate miter
read_verilog -formal M24.v
prep -top prove_M24
flatten
setundef -anyseq

[files]
gold
gate
M24.v
