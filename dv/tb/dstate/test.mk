DSTATE_TESTS := init random ecc

TESTS += $(addprefix dstate_,$(DSTATE_TESTS))

$(foreach t,$(DSTATE_TESTS),$(eval dstate_$(t).files := dv/tb/dstate/tb.f))
$(foreach t,$(DSTATE_TESTS),$(eval dstate_$(t).top := tb_dstate))
$(foreach t,$(DSTATE_TESTS),$(eval dstate_$(t).args := +TEST=$(t)))
