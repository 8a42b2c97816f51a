cm_dstate.v
