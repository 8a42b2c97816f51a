cm_dseq.v
