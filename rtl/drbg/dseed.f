cm_dseed.v
