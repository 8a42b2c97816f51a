[gold]
read_verilog -I gold/include gold/lib/cm_fifo.v gold/atc/cm_atc_rx.v gold/atc/cm_atc_regs.v gold/atc/cm_atc_look.v gold/atc/cm_atc_slots.v gold/atc/cm_atc_inval.v gold/atc/cm_atc.v
prep -top cm_atc -flatten

[gate]
read_verilog -I gate/include gate/lib/cm_fifo.v gate/atc/cm_atc_rx.v gate/atc/cm_atc_regs.v gate/atc/cm_atc_look.v gate/atc/cm_atc_slots.v gate/atc/cm_atc_inval.v gate/atc/cm_atc.v
prep -top cm_atc -flatten

# The mutant changes the page of a whole-function sweep, whose mask covers
# every page bit, so the clear bus is merged into the logic that reads it.
[match cm_atc]
gold-nomatch u_inval.clr_page
gold-nomatch u_look.clr_page
gold-nomatch u_slots.clr_page
gold-nomatch clr_page
gold-nomatch u_inval.clr_mask
gold-nomatch u_look.clr_mask
gold-nomatch u_slots.clr_mask
gold-nomatch clr_mask
gate-nomatch u_inval.clr_page
gate-nomatch u_look.clr_page
gate-nomatch u_slots.clr_page
gate-nomatch clr_page
gate-nomatch u_inval.clr_mask
gate-nomatch u_look.clr_mask
gate-nomatch u_slots.clr_mask
gate-nomatch clr_mask

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
