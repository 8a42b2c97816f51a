TB_TOP_FILES := rtl/cm_top_sim.f dv/tb/top/tb.f
TB_TOP_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py

TESTS += top_first_proof
top_first_proof.files := $(TB_TOP_FILES)
top_first_proof.top := tb_top
top_first_proof.seed := 11
top_first_proof.args := +TEST=first_proof +BLOCKS=20 +MAX_CYCLES=120000
top_first_proof.post := $(TB_TOP_CHECK) --min-blocks 20

TESTS += top_random_all_s1
top_random_all_s1.files := $(TB_TOP_FILES)
top_random_all_s1.top := tb_top
top_random_all_s1.seed := 1
top_random_all_s1.random_init := cm_top
top_random_all_s1.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s1.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_random_all_s2
top_random_all_s2.files := $(TB_TOP_FILES)
top_random_all_s2.top := tb_top
top_random_all_s2.seed := 2
top_random_all_s2.random_init := cm_top
top_random_all_s2.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s2.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_reset_mid_traffic
top_reset_mid_traffic.files := $(TB_TOP_FILES)
top_reset_mid_traffic.top := tb_top
top_reset_mid_traffic.seed := 7
top_reset_mid_traffic.args := +TEST=reset_mid_traffic +MAX_CYCLES=120000
top_reset_mid_traffic.post := $(TB_TOP_CHECK) --min-blocks 8 --epochs 2

TESTS += top_read_bound
top_read_bound.files := $(TB_TOP_FILES)
top_read_bound.top := tb_top
top_read_bound.seed := 5
top_read_bound.args := +TEST=read_bound +MAX_CYCLES=40000
top_read_bound.post := $(TB_TOP_CHECK) --expect-none

TESTS += top_random_all_s3
top_random_all_s3.files := $(TB_TOP_FILES)
top_random_all_s3.top := tb_top
top_random_all_s3.seed := 3
top_random_all_s3.random_init := cm_top
top_random_all_s3.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s3.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_random_all_s4
top_random_all_s4.files := $(TB_TOP_FILES)
top_random_all_s4.top := tb_top
top_random_all_s4.seed := 4
top_random_all_s4.random_init := cm_top
top_random_all_s4.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s4.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_random_all_s5
top_random_all_s5.files := $(TB_TOP_FILES)
top_random_all_s5.top := tb_top
top_random_all_s5.seed := 5
top_random_all_s5.random_init := cm_top
top_random_all_s5.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s5.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_random_all_s6
top_random_all_s6.files := $(TB_TOP_FILES)
top_random_all_s6.top := tb_top
top_random_all_s6.seed := 6
top_random_all_s6.random_init := cm_top
top_random_all_s6.args := +TEST=random_all +RUN_CYCLES=40000 +MAX_CYCLES=120000
top_random_all_s6.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_read_bound_edge
top_read_bound_edge.files := $(TB_TOP_FILES)
top_read_bound_edge.top := tb_top
top_read_bound_edge.seed := 21
top_read_bound_edge.args := +TEST=read_bound_edge +MAX_CYCLES=60000
top_read_bound_edge.post := $(TB_TOP_CHECK) --expect-none

TESTS += top_credit_starved
top_credit_starved.files := $(TB_TOP_FILES)
top_credit_starved.top := tb_top
top_credit_starved.seed := 22
top_credit_starved.random_init := cm_top
top_credit_starved.args := +TEST=credit_starved +RUN_CYCLES=30000 +MAX_CYCLES=150000
top_credit_starved.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_throughput
top_throughput.files := $(TB_TOP_FILES)
top_throughput.top := tb_top
top_throughput.seed := 31
top_throughput.args := +TEST=throughput +MAX_CYCLES=230000
top_throughput.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_fairness
top_fairness.files := $(TB_TOP_FILES)
top_fairness.top := tb_top
top_fairness.seed := 32
top_fairness.args := +TEST=fairness +MAX_CYCLES=230000
top_fairness.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_idle_release
top_idle_release.files := $(TB_TOP_FILES)
top_idle_release.top := tb_top
top_idle_release.seed := 33
top_idle_release.args := +TEST=idle_release +MAX_CYCLES=70000
top_idle_release.post := $(TB_TOP_CHECK) --min-blocks 1

# READ BOUND UNDER TX STALLS AND SHORT CREDITS
TESTS += top_read_bound_stall
top_read_bound_stall.files := $(TB_TOP_FILES)
top_read_bound_stall.top := tb_top
top_read_bound_stall.seed := 23
top_read_bound_stall.args := +TEST=read_bound_stall +MAX_CYCLES=60000
top_read_bound_stall.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_read_bound_cred1
top_read_bound_cred1.files := $(TB_TOP_FILES)
top_read_bound_cred1.top := tb_top
top_read_bound_cred1.seed := 24
top_read_bound_cred1.args := +TEST=read_bound_cred1 +MAX_CYCLES=60000
top_read_bound_cred1.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_read_bound_edge_stall
top_read_bound_edge_stall.files := $(TB_TOP_FILES)
top_read_bound_edge_stall.top := tb_top
top_read_bound_edge_stall.seed := 25
top_read_bound_edge_stall.args := +TEST=read_bound_edge_stall +MAX_CYCLES=60000
top_read_bound_edge_stall.post := $(TB_TOP_CHECK) --expect-none

# SEED PORT
TESTS += top_seed_basic
top_seed_basic.files := $(TB_TOP_FILES)
top_seed_basic.top := tb_top
top_seed_basic.seed := 41
top_seed_basic.args := +TEST=seed_basic +SEEDS=8 +MAX_CYCLES=120000
top_seed_basic.post := $(TB_TOP_CHECK) --min-blocks 8

TESTS += top_seed_bound
top_seed_bound.files := $(TB_TOP_FILES)
top_seed_bound.top := tb_top
top_seed_bound.seed := 42
top_seed_bound.args := +TEST=seed_bound +MAX_CYCLES=120000
top_seed_bound.post := $(TB_TOP_CHECK) --min-blocks 33

TESTS += top_seed_failed
top_seed_failed.files := $(TB_TOP_FILES)
top_seed_failed.top := tb_top
top_seed_failed.seed := 43
top_seed_failed.args := +TEST=seed_failed +MAX_CYCLES=60000
top_seed_failed.post := $(TB_TOP_CHECK) --expect-none

TESTS += top_seed_wanted
top_seed_wanted.files := $(TB_TOP_FILES)
top_seed_wanted.top := tb_top
top_seed_wanted.seed := 44
top_seed_wanted.args := +TEST=seed_wanted +MAX_CYCLES=300000
top_seed_wanted.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_seed_ring
top_seed_ring.files := $(TB_TOP_FILES)
top_seed_ring.top := tb_top
top_seed_ring.seed := 45
top_seed_ring.args := +TEST=seed_ring +MAX_CYCLES=120000
top_seed_ring.post := $(TB_TOP_CHECK) --min-blocks 20

TESTS += top_seed_flr
top_seed_flr.files := $(TB_TOP_FILES)
top_seed_flr.top := tb_top
top_seed_flr.seed := 46
top_seed_flr.args := +TEST=seed_flr +MAX_CYCLES=200000
top_seed_flr.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_seed_second
top_seed_second.files := $(TB_TOP_FILES)
top_seed_second.top := tb_top
top_seed_second.seed := 47
top_seed_second.args := +TEST=seed_second +MAX_CYCLES=200000
top_seed_second.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_seed_ded
top_seed_ded.files := $(TB_TOP_FILES)
top_seed_ded.top := tb_top
top_seed_ded.seed := 48
top_seed_ded.args := +TEST=seed_ded +MAX_CYCLES=60000
top_seed_ded.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_seed_throughput
top_seed_throughput.files := $(TB_TOP_FILES)
top_seed_throughput.top := tb_top
top_seed_throughput.seed := 49
top_seed_throughput.args := +TEST=seed_throughput +MAX_CYCLES=230000
top_seed_throughput.post := $(TB_TOP_CHECK) --min-blocks 1

TESTS += top_seed_refusal_wait
top_seed_refusal_wait.files := $(TB_TOP_FILES)
top_seed_refusal_wait.top := tb_top
top_seed_refusal_wait.seed := 50
top_seed_refusal_wait.args := +TEST=seed_refusal_wait +MAX_CYCLES=80000
top_seed_refusal_wait.post := $(TB_TOP_CHECK) --min-blocks 8

TESTS += top_seed_overlap
top_seed_overlap.files := $(TB_TOP_FILES)
top_seed_overlap.top := tb_top
top_seed_overlap.seed := 50
top_seed_overlap.args := +TEST=seed_overlap +MAX_CYCLES=40000
top_seed_overlap.post := $(TB_TOP_CHECK) --expect-none
