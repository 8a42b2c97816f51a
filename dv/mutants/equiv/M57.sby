[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/drbg/cm_dseed.v
prep -top cm_dseed
memory_map
opt_clean
rename cm_dseed gold
design -stash gold
read_verilog -I gate/include gate/drbg/cm_dseed.v
prep -top cm_dseed
memory_map
opt_clean
rename cm_dseed gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every register but beat_status_s1 is compared with the outputs, and beat_status_s1 is
# brought out of both copies on its own.
expose -dff -shared gold/* gate/* %u w:beat_status_s1 %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.beat_status_s1 miter/w:gate.beat_status_s1
# The top checks the mutated register whenever the registered beat is valid.
cd miter
rename gold.beat_status_s1 mutated_gold
rename gate.beat_status_s1 mutated_gate
rename gold_beat_valid_s1 guard
cd
read_verilog -formal prove_guarded.v
chparam -set W 2 prove_guarded
prep -top prove_guarded
flatten
setundef -anyseq

[files]
gold
gate
prove_guarded.v
