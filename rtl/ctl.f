+incdir+include
ctl/cm_ctl_rid.v
ctl/cm_ctl_flr.v
ctl/cm_ctl_errq.v
ctl/cm_ctl.v
