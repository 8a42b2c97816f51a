RAND_FILES := rtl/cm_top_sim.f dv/tb/random/tb.f
RAND_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect random_expect.txt --min-blocks 300

TESTS += rand_s1
rand_s1.files := $(RAND_FILES)
rand_s1.top := tb_top
rand_s1.seed := 1
rand_s1.random_init := cm_top
rand_s1.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s1.post := $(RAND_CHECK)

TESTS += rand_s2
rand_s2.files := $(RAND_FILES)
rand_s2.top := tb_top
rand_s2.seed := 2
rand_s2.random_init := cm_top
rand_s2.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s2.post := $(RAND_CHECK)

TESTS += rand_s3
rand_s3.files := $(RAND_FILES)
rand_s3.top := tb_top
rand_s3.seed := 3
rand_s3.random_init := cm_top
rand_s3.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s3.post := $(RAND_CHECK)

TESTS += rand_s4
rand_s4.files := $(RAND_FILES)
rand_s4.top := tb_top
rand_s4.seed := 4
rand_s4.random_init := cm_top
rand_s4.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s4.post := $(RAND_CHECK)

TESTS += rand_s5
rand_s5.files := $(RAND_FILES)
rand_s5.top := tb_top
rand_s5.seed := 5
rand_s5.random_init := cm_top
rand_s5.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s5.post := $(RAND_CHECK)

TESTS += rand_s6
rand_s6.files := $(RAND_FILES)
rand_s6.top := tb_top
rand_s6.seed := 6
rand_s6.random_init := cm_top
rand_s6.args := +TEST=random +RUN_CYCLES=250000 +MAX_CYCLES=450000
rand_s6.post := $(RAND_CHECK)
