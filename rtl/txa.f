+incdir+include
lib/cm_fifo.v
txa/cm_txa_hdr.v
txa/cm_txa_port.v
txa/cm_txa_cred.v
txa/cm_txa_arb.v
txa/cm_txa_pmux.v
txa/cm_txa.v
