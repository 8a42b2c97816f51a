# Synthesis of one unit at the ASAP7 slow corner (gatesyn).
# Arguments: top module, file list, SDC, output folder and, for the
# equivalence check, a folder for the inner stages.
lassign $argv top file_list sdc out_dir stages_dir

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/fakeram7_2048x39.lib \
  $lib_dir/fakeram7_64x256.lib \
  $lib_dir/fakeram_256x128.lib]

# Dont-use list of the platform configuration
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# FILE LIST
# A line "-F list" reads a nested list, whose paths are relative to it.
set sources {}
set includes {}
proc read_list {file_list} {
  global sources includes
  set list_dir [file dirname [file normalize $file_list]]
  set fh [open $file_list r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [lrange [split $line +] 2 end] {
        if {$dir ne ""} {
          lappend includes [file join $list_dir $dir]
        }
      }
    } elseif {[string match "-F *" $line]} {
      read_list [file join $list_dir [string trim [string range $line 2 end]]]
    } else {
      lappend sources [file join $list_dir $line]
    }
  }
  close $fh
}
read_list $file_list

# PORT CLASSES
# Each output bit is "through" when an input port other than clk and rst_n
# reaches it, "logic" when only registers do but through a gate other than a
# buffer or an inverter, and "registered" otherwise. An SRAM macro counts as a
# register. Each line gives the worst setup slack at the port, and the
# through lines the inputs as well. Input ports follow with their slack.
proc port_report {file_name} {
  foreach cell [all_registers -cells] {
    set state([get_full_name $cell]) 1
  }
  set fh [open $file_name w]
  foreach port [all_outputs] {
    set name [get_full_name $port]
    set inputs {}
    foreach start [get_fanin -to $port -startpoints_only] {
      set start_name [get_full_name $start]
      if {[string first / $start_name] < 0 && $start_name ne "clk" && $start_name ne "rst_n"} {
        lappend inputs $start_name
      }
    }
    set gates 0
    foreach cell [get_fanin -to $port -only_cells] {
      if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
        continue
      }
      if {[info exists state([get_full_name $cell])] || [get_property $cell is_macro]} {
        continue
      }
      incr gates
    }
    set slack [format %.1f [get_property $port slack_max]]
    if {[llength $inputs] > 0} {
      puts $fh "through $name $slack $gates [lsort $inputs]"
    } elseif {$gates > 0} {
      puts $fh "logic $name $slack $gates"
    } else {
      puts $fh "registered $name $slack 0"
    }
  }
  foreach port [all_inputs -no_clocks] {
    puts $fh "input [get_full_name $port] [format %.1f [get_property $port slack_max]]"
  }
  close $fh
}

# READ AND BUILD
read_liberty -dont_use $dont_use {*}$libs
set rtl_options [list -top $top -language 1364-2005]
foreach dir $includes {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options {*}$sources
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
# On the whole design the slack estimate that synthesis aims at and the timing
# report part by up to about 100 ps on the deepest paths. SYNTH_AIM sets the
# share of the period that synthesis aims at, to keep that much in hand.
if {[info exists ::env(SYNTH_AIM)] && $::env(SYNTH_AIM) ne ""} {
  set_layout_estimate -figures [list aim $::env(SYNTH_AIM)]
}
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# REPORTS
file mkdir $out_dir
write_verilog $out_dir/$top.v
report_checks -path_count 1 > $out_dir/worst_path.txt
report_estimate -path_count 3 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 20000 -format end > $out_dir/endpoints_all.txt
report_design_area > $out_dir/area.txt
port_report $out_dir/ports.txt
report_cell_usage > $out_dir/cells.txt
report_wns
report_tns
report_design_area
