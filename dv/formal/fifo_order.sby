[options]
timeout 600
mode prove

[engines]
abc pdr

[script]
read_slang -I . cm_fifo.v fifo_order.sv --top prove_fifo_order
prep -top prove_fifo_order

[files]
../../rtl/include/cm_widths.vh
../../rtl/lib/cm_fifo.v
fifo_order.sv
