cm_dkat.v
