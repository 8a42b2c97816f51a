[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/drbg/cm_dseq_load.v
prep -top cm_dseq_load
rename cm_dseq_load gold
design -stash gold
read_verilog -I gate/include gate/drbg/cm_dseq_load.v
prep -top cm_dseq_load
rename cm_dseq_load gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every register but need_state_q is compared with the outputs, and
# need_state_q is brought out of both copies on its own.
expose -dff -shared gold/* gate/* %u w:need_state_q %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.need_state_q miter/w:gate.need_state_q
# The top checks the mutated register whenever a load is in progress (busy).
cd miter
rename gold.need_state_q mutated_gold
rename gate.need_state_q mutated_gate
rename gold_busy guard
cd
read_verilog -formal prove_guarded.v
chparam -set W 1 prove_guarded
prep -top prove_guarded
flatten
setundef -anyseq

[files]
gold
gate
prove_guarded.v
