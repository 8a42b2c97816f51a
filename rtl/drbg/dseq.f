cm_dseq_table.v
cm_dseq_start.v
cm_dseq_load.v
cm_dseq_issue.v
cm_dseq_collect.v
cm_dseq.v
