cm_drsp_fifo.v
cm_drsp.v
