[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/atc/cm_atc_look.v
prep -top cm_atc_look
memory_map
# Out-of-range reads and other undefined bits resolve to zero in both copies
# alike, as they would in two netlists synthesized the same way.
techmap t:$shiftx
setundef -zero
opt_clean
rename cm_atc_look gold
design -stash gold
read_verilog -I gate/include gate/atc/cm_atc_look.v
prep -top cm_atc_look
memory_map
techmap t:$shiftx
setundef -zero
opt_clean
rename cm_atc_look gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every register but keep_q is compared with the outputs, and keep_q is
# brought out of both copies on its own.
expose -dff -shared gold/* gate/* %u w:keep_q %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.keep_q miter/w:gate.keep_q
# The top checks the mutated register in every cycle out of reset whose last
# edge was not in reset; victim_q is compared in every cycle.
cd miter
rename gold.keep_q mutated_gold
rename gate.keep_q mutated_gate
cd
read_verilog -formal prove_reset.v
chparam -set W 64 prove_reset
prep -top prove_reset
flatten
setundef -anyseq

[files]
gold
gate
prove_reset.v
