[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/drbg/cm_dseq_table.v gold/drbg/cm_dseq_start.v gold/drbg/cm_dseq_load.v gold/drbg/cm_dseq_issue.v gold/drbg/cm_dseq_collect.v gold/drbg/cm_dseq.v
prep -top cm_dseq
flatten
memory_map
opt_clean
rename cm_dseq gold
design -stash gold
read_verilog -I gate/include gate/drbg/cm_dseq_table.v gate/drbg/cm_dseq_start.v gate/drbg/cm_dseq_load.v gate/drbg/cm_dseq_issue.v gate/drbg/cm_dseq_collect.v gate/drbg/cm_dseq.v
prep -top cm_dseq
flatten
memory_map
opt_clean
rename cm_dseq gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# dseq_drsp_instance, the mutated register and an output, is taken out of the
# compared ports and brought out of both copies on its own.
delete -port gold/w:dseq_drsp_instance gate/w:dseq_drsp_instance
expose -dff -shared gold/* gate/* %u w:*dseq_drsp_instance %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.dseq_drsp_instance miter/w:gate.dseq_drsp_instance
read_verilog -formal M37.v
prep -top prove_M37
flatten
setundef -anyseq

[files]
gold
gate
M37.v
