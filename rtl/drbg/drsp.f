cm_drsp.v
