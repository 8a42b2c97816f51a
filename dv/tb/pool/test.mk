POOL_TESTS := drr cap_b2b wait_refill zero_race ecc starve lapse ring_cap flr_pair ring_race reset seed
POOL_TESTS += seed_refusal_wait seed_held_wait

TESTS += $(addprefix pool_,$(POOL_TESTS))

$(foreach t,$(POOL_TESTS),$(eval pool_$(t).files := rtl/pool.f dv/tb/pool/tb.f))
$(foreach t,$(POOL_TESTS),$(eval pool_$(t).top := tb_pool))
$(foreach t,$(POOL_TESTS),$(eval pool_$(t).args := +TEST=$(t)))

pool_reset.random_init := cm_pool
