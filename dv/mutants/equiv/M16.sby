[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_verilog -I gold/include gold/rxd/cm_rxd_rb.v
prep -top cm_rxd_rb
rename cm_rxd_rb gold
design -stash gold
read_verilog -I gate/include gate/rxd/cm_rxd_rb.v
prep -top cm_rxd_rb
rename cm_rxd_rb gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every register but s2_second is compared with the outputs, and s2_second
# is brought out of both copies on its own.
expose -dff -shared gold/* gate/* %u w:s2_second %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.s2_second miter/w:gate.s2_second
# The top checks the mutated register in every cycle out of reset whose last
# edge was not in reset; rb_addr, rb_wdata and rb_be are outputs and agree in
# every cycle.
cd miter
rename gold.s2_second mutated_gold
rename gate.s2_second mutated_gate
cd
read_verilog -formal prove_reset.v
chparam -set W 1 prove_reset
prep -top prove_reset
flatten
setundef -anyseq

[files]
gold
gate
prove_reset.v
