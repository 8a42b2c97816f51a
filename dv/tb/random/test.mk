RAND_FILES := rtl/cm_top_sim.f dv/tb/random/tb.f
RAND_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect random_expect.txt --min-blocks 300

# One test per seed, each from a random initial state
define rand_test
TESTS += rand_s$(1)
rand_s$(1).files := $(RAND_FILES)
rand_s$(1).top := tb_top
rand_s$(1).seed := $(1)
rand_s$(1).random_init := cm_top
rand_s$(1).args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s$(1).post := $(RAND_CHECK)
endef

$(foreach seed,1 2 3 4 5 6,$(eval $(call rand_test,$(seed))))
