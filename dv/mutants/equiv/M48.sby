[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -I gold/include gold/drbg/cm_daes_sbox.v gold/drbg/cm_daes_round.v gold/drbg/cm_daes_key.v gold/drbg/cm_daes.v
prep -top cm_daes
flatten
memory_map
opt_clean
rename cm_daes gold
design -stash gold
# Slang refuses the mutant's window[14], which the window array does not
# hold. The Verilog frontend drops that write, as a simulator does.
read_verilog -I gate/include gate/drbg/cm_daes_sbox.v gate/drbg/cm_daes_round.v gate/drbg/cm_daes_key.v gate/drbg/cm_daes.v
prep -top cm_daes
flatten
memory_map
opt_clean
rename cm_daes gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs gold gate miter
read_verilog -formal M48.v
prep -top prove_M48
flatten
# Registers of the two copies with the same inputs are merged here, so the
# round logic is shared and the solver sees one pipeline.
opt
setundef -anyseq

[files]
gold
gate
M48.v
