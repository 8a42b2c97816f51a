// SR-IOV sideband, driven on the ports and told to the reference model
task automatic set_sideband(bit enable, int vfs, bit [15:0] pf, bit [15:0] offset,
                            bit [15:0] stride);
  vif.vf_enable             = enable;
  vif.num_vfs               = vfs;
  vif.pf_rid                = pf;
  vif.first_vf_offset       = offset;
  vif.vf_stride             = stride;
  ref_model.vf_enable       = enable;
  ref_model.num_vfs         = vfs;
  ref_model.pf_rid          = pf;
  ref_model.first_vf_offset = offset;
  ref_model.vf_stride       = stride;
endtask
