+incdir+include
lib/cm_fifo.v
msix/cm_msix.v
