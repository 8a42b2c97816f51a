cm_dcmd.v
