+incdir+include
lib/cm_fifo.v
rxd/cm_rxd_parse.v
rxd/cm_rxd_atcq.v
rxd/cm_rxd_check.v
rxd/cm_rxd_rb.v
rxd/cm_rxd_np.v
rxd/cm_rxd.v
