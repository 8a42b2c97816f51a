source $::env(SCRIPTS_DIR)/util.tcl

# LIBRARIES
# Each run times one corner from that corner's Liberty alone. With both
# corners loaded, the BC corner borrows the arcs of the linked SS cells and
# passes by the unconditional A and B to Y arcs that the FF views of XOR2 and
# XNOR2 add, which makes its hold figures optimistic.
set corner $::env(SIGNOFF_CORNER)
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
  puts "liberty [file tail $lib]"
}

# The layout is read as DEF, which every OpenROAD build takes
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : {}}] {
  read_lef $lef
}
read_def $::env(RESULTS_DIR)/6_final.def

# ROUTING
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "nets $signal_nets unrouted $unrouted"

# TIMING
# The project's constraints are read rather than 6_final.sdc, whose driving
# cells name the SS library, which the BC run does not load.
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# WORST SLACK
puts "corner $corner"
report_checks -path_delay max -format slack_only -digits 1
report_checks -path_delay min -format slack_only -digits 1

# WORST PATHS
set paths $::env(REPORTS_DIR)/signoff_[string tolower $corner].rpt
report_checks -path_delay max -group_path_count 1 -fields {slew cap input_pin} -digits 1 > $paths
report_checks -path_delay min -group_path_count 1 -fields {slew cap input_pin} -digits 1 >> $paths
