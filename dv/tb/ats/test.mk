ATS_FILES := rtl/cm_top_sim.f dv/tb/ats/tb.f
ATS_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect ring_expect.txt

TESTS += ats_basic
ats_basic.files := $(ATS_FILES)
ats_basic.top := tb_top
ats_basic.seed := 61
ats_basic.args := +TEST=ats_basic +MAX_CYCLES=400000
ats_basic.post := $(ATS_CHECK) --min-blocks 400

TESTS += ats_cross
ats_cross.files := $(ATS_FILES)
ats_cross.top := tb_top
ats_cross.seed := 62
ats_cross.args := +TEST=ats_cross +MAX_CYCLES=600000
ats_cross.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_wrap_fault
ats_wrap_fault.files := $(ATS_FILES)
ats_wrap_fault.top := tb_top
ats_wrap_fault.seed := 63
ats_wrap_fault.args := +TEST=ats_wrap_fault +MAX_CYCLES=700000
ats_wrap_fault.post := $(ATS_CHECK) --min-blocks 400

TESTS += ats_dr1
ats_dr1.files := $(ATS_FILES)
ats_dr1.top := tb_top
ats_dr1.seed := 64
ats_dr1.args := +TEST=ats_dr1 +MAX_CYCLES=500000
ats_dr1.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_dr2
ats_dr2.files := $(ATS_FILES)
ats_dr2.top := tb_top
ats_dr2.seed := 65
ats_dr2.args := +TEST=ats_dr2 +MAX_CYCLES=500000
ats_dr2.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_dr10
ats_dr10.files := $(ATS_FILES)
ats_dr10.top := tb_top
ats_dr10.seed := 66
ats_dr10.args := +TEST=ats_dr10 +MAX_CYCLES=2300000
ats_dr10.post := $(ATS_CHECK) --min-blocks 7000

TESTS += ats_r2
ats_r2.files := $(ATS_FILES)
ats_r2.top := tb_top
ats_r2.seed := 67
ats_r2.args := +TEST=ats_r2 +MAX_CYCLES=500000
ats_r2.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_r4
ats_r4.files := $(ATS_FILES)
ats_r4.top := tb_top
ats_r4.seed := 68
ats_r4.args := +TEST=ats_r4 +MAX_CYCLES=500000
ats_r4.post := $(ATS_CHECK) --min-blocks 40

TESTS += ats_throughput
ats_throughput.files := $(ATS_FILES)
ats_throughput.top := tb_top
ats_throughput.seed := 69
ats_throughput.args := +TEST=ats_throughput +MAX_CYCLES=300000
ats_throughput.post := $(ATS_CHECK) --min-blocks 600

TESTS += ats_random_s1
ats_random_s1.files := $(ATS_FILES)
ats_random_s1.top := tb_top
ats_random_s1.seed := 1
ats_random_s1.random_init := cm_top
ats_random_s1.args := +TEST=ats_random +RUN_CYCLES=300000 +MAX_CYCLES=500000
ats_random_s1.post := $(ATS_CHECK) --min-blocks 400

TESTS += ats_random_s2
ats_random_s2.files := $(ATS_FILES)
ats_random_s2.top := tb_top
ats_random_s2.seed := 2
ats_random_s2.random_init := cm_top
ats_random_s2.args := +TEST=ats_random +RUN_CYCLES=300000 +MAX_CYCLES=500000
ats_random_s2.post := $(ATS_CHECK) --min-blocks 400

TESTS += ats_random_s3
ats_random_s3.files := $(ATS_FILES)
ats_random_s3.top := tb_top
ats_random_s3.seed := 3
ats_random_s3.random_init := cm_top
ats_random_s3.args := +TEST=ats_random +RUN_CYCLES=300000 +MAX_CYCLES=500000
ats_random_s3.post := $(ATS_CHECK) --min-blocks 400

TESTS += ats_withdraw
ats_withdraw.files := $(ATS_FILES)
ats_withdraw.top := tb_top
ats_withdraw.seed := 70
ats_withdraw.args := +TEST=ats_withdraw +MAX_CYCLES=1500000
ats_withdraw.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_master_off
ats_master_off.files := $(ATS_FILES)
ats_master_off.top := tb_top
ats_master_off.seed := 71
ats_master_off.args := +TEST=ats_master_off +MAX_CYCLES=600000
ats_master_off.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_credits_zero
ats_credits_zero.files := $(ATS_FILES)
ats_credits_zero.top := tb_top
ats_credits_zero.seed := 72
ats_credits_zero.args := +TEST=ats_credits_zero +MAX_CYCLES=600000
ats_credits_zero.post := $(ATS_CHECK) --min-blocks 100

TESTS += ats_sweep_fault
ats_sweep_fault.files := $(ATS_FILES)
ats_sweep_fault.top := tb_top
ats_sweep_fault.seed := 73
ats_sweep_fault.args := +TEST=ats_sweep_fault +MAX_CYCLES=1500000
ats_sweep_fault.post := $(ATS_CHECK) --min-blocks 40

TESTS += ats_unexp_func
ats_unexp_func.files := $(ATS_FILES)
ats_unexp_func.top := tb_top
ats_unexp_func.seed := 74
ats_unexp_func.args := +TEST=ats_unexp_func +MAX_CYCLES=100000
ats_unexp_func.post := $(ATS_CHECK) --expect-none

TESTS += ring_disable_race
ring_disable_race.files := $(ATS_FILES)
ring_disable_race.top := tb_top
ring_disable_race.seed := 75
ring_disable_race.args := +TEST=ring_disable_race +MAX_CYCLES=150000
ring_disable_race.post := $(ATS_CHECK) --expect-none
