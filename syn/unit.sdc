# Times in ps, the unit of the ASAP7 libraries
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

# CLOCK MARGINS
# The clock is shared with the PCIe controller, and its period jitter takes
# 40 ps, about 2 % of the period, from every setup path.
set_clock_uncertainty -setup 40 [get_clocks clk]
# Hold keeps 20 ps for the clock skew between units, which a unit laid out
# alone does not see.
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DRIVE AND LOAD
# A BUFx2 drives every input but the clock, as the top-level buffer on the net
# drives a unit pin.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
# An output drives four BUFx2 inputs (0.51 fF each in the SS Liberty, 0.58 fF
# in the FF one) and about 10 um of wire at the platform's 0.17 fF/um, so
# 4 fF.
set_load 4 [all_outputs]

# The design's name reads as an object in synthesis and as a string in the
# router.
set design [current_design]
catch {set design [get_name $design]}

proc ports_named {names} {
  set found {}
  foreach name $names {
    foreach port [get_ports -quiet $name] {
      lappend found $port
    }
  }
  return $found
}

proc port_budget {ports input_share output_share} {
  global clk_period
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$input_share * $clk_period}] -clock clk $port
    } else {
      set_output_delay -max [expr {$output_share * $clk_period}] -clock clk $port
    }
  }
}

# CONTROLLER BUDGET
# The ports of cm_top meet the controller, which takes 30 % of the period on
# each side. The CTR_DRBG engine's ports get the same budget.
set top_level [expr {$design eq "cm_top" || $design eq "cm_drbg"}]
if {$top_level} {
  set data_inputs [all_inputs -no_clocks]
  set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
  set_input_delay -min [expr {0.05 * $clk_period}] -clock clk $data_inputs
  set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
  set_output_delay -min 0 -clock clk [all_outputs]
}

# UNIT BUDGETS
# A unit port has the name of the top-level net it sits on, so one rule by
# name sets both ends of every net. On every net the sender's output delay and
# the receiver's input delay add up to 110 % of the period, which leaves 10 %
# (208 ps) to the wire and its buffers. Port delays count from the clock pin,
# so the insertion delay of the sender's tree (about 200 ps at the slow
# corner) is spent inside its output budget, while the receiver's tree adds
# the same to its input budget. On the chip the two trees cancel. Most unit
# outputs leave a register and a few gates, so a sender keeps 30 % of the
# period for tree, clock-to-Q and logic, and its receiver gets 60 %.
# The minimum delays agree as well: an output holds for 4 % of the period
# (83 ps), and a receiver counts on no more. A unit's clock tree reaches its
# flops about 55 ps after the clock pin at the fast corner, so a registered
# output holds for about 100 ps.
# The layout constraints carry the same budgets, so change both together.
if {!$top_level} {
  # Synthesis and placement time with ideal clocks, so they are given the
  # tree's delay at the slow corner (117 ps in cm_ctl, 219 ps in cm_atc).
  # Once the tree is built, its own delay counts.
  set_clock_latency 200 [get_clocks clk]

  set data_inputs [all_inputs -no_clocks]
  set_input_delay -max [expr {0.40 * $clk_period}] -clock clk $data_inputs
  set_input_delay -min [expr {0.04 * $clk_period}] -clock clk $data_inputs
  set_output_delay -max [expr {0.70 * $clk_period}] -clock clk [all_outputs]
  set_output_delay -min [expr {-0.04 * $clk_period}] -clock clk [all_outputs]

  # Nets on a port of cm_top. The controller's 30 % and the wire leave the
  # unit 60 % of the period.
  port_budget [ports_named {
    rx_valid rx_ready rx_sop rx_eop rx_data rx_func rx_np_ok
    tx_valid tx_ready tx_sop tx_eop tx_data
    cred_ph_limit cred_pd_limit cred_nph_limit cred_npd_limit cred_cplh_limit cred_cpld_limit
    cred_ph_inf cred_pd_inf cred_nph_inf cred_npd_inf cred_cplh_inf cred_cpld_inf
    flr_req flr_done bus_master_en msix_en msix_fmask
    vf_enable num_vfs pf_rid first_vf_offset vf_stride
    err_valid err_ready err_func err_type err_hdr_valid err_overflow err_hdr
    src_bit src_valid
    seed_req_valid seed_req_ready seed_req_instance seed_req_gen
    seed_rsp_valid seed_rsp_ready seed_rsp_instance seed_rsp_gen seed_rsp_data seed_rsp_last
    seed_rsp_status
  }] 0.40 0.40

  # Outputs that leave a flop with at most one gate after it, and whose
  # receiver has a long path behind the port or passes the net on to an
  # output. The sender needs only tree and clock-to-Q, so it keeps 20 % and
  # the receiver gets 70 %.
  port_budget [ports_named {
    atc_txa_inv_valid dma_txa_valid msix_txa_valid atc_txa_req_valid
    rxd_ctl_err_func
  }] 0.30 0.80

  # Nets split evenly: queue heads that both ends read through logic, outputs
  # with a deep cone and a short receiver, and the readies of the transmit
  # arbiter. The valids that reach these readies arrive at 30 %, which leaves
  # the arbiter 15 % of the period.
  port_budget [ports_named {
    rxd_txa_sop rxd_txa_eop dma_txa_sop dma_txa_eop dma_txa_data
    sfe_health_event sfe_src_state cnd_pool_digest cnd_pool_src
    txa_msix_ready txa_atc_inv_ready
  }] 0.55 0.55

  # Queue heads read through a multiplexer, and outputs that an input of the
  # default class reaches through logic. The sender keeps 55 %, so a path
  # from an input at 40 % to a listed output has 15 % of the period. An input
  # that reaches an output of this class must therefore arrive by 40 %, and
  # one that reaches an output of the even class by 30 %.
  port_budget [ports_named {
    rxd_txa_data
    rxd_atc_valid rxd_atc_sop rxd_atc_eop rxd_atc_data rxd_atc_func
    rxd_hrt_func rxd_hrt_rid rxd_hrt_tag rxd_hrt_tc rxd_hrt_attr rxd_hrt_len
    rxd_hrt_la rxd_hrt_bc rxd_hrt_arrival
    pool_hrt_level sfe_cnd_blk_data
    cnd_sfe_blk_take pool_dma_req_ready dma_flr_done txa_dma_ready
  }] 0.65 0.45
}

# rst_n leaves the top-level reset synchronizer and its release is timed there.
# The net is not buffered before placement, so timing it here would only show a
# fan-out of several thousand flops.
set_false_path -from [get_ports rst_n]
