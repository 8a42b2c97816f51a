DSEED_TESTS := basic status late shape flr cancel held_flr kat random

TESTS += $(addprefix dseed_,$(DSEED_TESTS))

$(foreach t,$(DSEED_TESTS),$(eval dseed_$(t).files := dv/tb/dseed/tb.f))
$(foreach t,$(DSEED_TESTS),$(eval dseed_$(t).top := tb_dseed))
$(foreach t,$(DSEED_TESTS),$(eval dseed_$(t).args := +TEST=$(t)))
