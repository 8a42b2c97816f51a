DSEQ_TESTS := basic gen_a random flr credit raw throughput gen_end

TESTS += $(addprefix dseq_,$(DSEQ_TESTS))

$(foreach t,$(DSEQ_TESTS),$(eval dseq_$(t).files := rtl/drbg/dseq.f dv/tb/dseq/tb.f))
$(foreach t,$(DSEQ_TESTS),$(eval dseq_$(t).top := tb_dseq))
$(foreach t,$(DSEQ_TESTS),$(eval dseq_$(t).args := +TEST=$(t)))
