package cm_dv_pkg;
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  `include "cm_regs.vh"

  `include "cm_tlp_items.sv"
  `include "cm_ref_model.sv"
  `include "cm_host_mem.sv"
  `include "cm_noise_model.sv"
  `include "cm_host_agent.sv"
  `include "cm_ctrl_model.sv"
  `include "cm_seed_agent.sv"
  `include "cm_xlat_agent.sv"
  `include "cm_guest_model.sv"
  `include "cm_ring_guest.sv"
endpackage
