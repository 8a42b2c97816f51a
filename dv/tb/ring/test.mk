RING_FILES := rtl/cm_top_sim.f dv/tb/ring/tb.f
RING_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect ring_expect.txt

TESTS += ring_basic
ring_basic.files := $(RING_FILES)
ring_basic.top := tb_top
ring_basic.seed := 41
ring_basic.args := +TEST=ring_basic +MAX_CYCLES=160000
ring_basic.post := $(RING_CHECK) --min-blocks 60

TESTS += ring_full
ring_full.files := $(RING_FILES)
ring_full.top := tb_top
ring_full.seed := 42
ring_full.args := +TEST=ring_full +MAX_CYCLES=300000
ring_full.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_shutdown
ring_shutdown.files := $(RING_FILES)
ring_shutdown.top := tb_top
ring_shutdown.seed := 43
ring_shutdown.args := +TEST=ring_shutdown +MAX_CYCLES=250000
ring_shutdown.post := $(RING_CHECK) --min-blocks 40

TESTS += ring_mixed_s1
ring_mixed_s1.files := $(RING_FILES)
ring_mixed_s1.top := tb_top
ring_mixed_s1.seed := 1
ring_mixed_s1.random_init := cm_top
ring_mixed_s1.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s1.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_mixed_s2
ring_mixed_s2.files := $(RING_FILES)
ring_mixed_s2.top := tb_top
ring_mixed_s2.seed := 2
ring_mixed_s2.random_init := cm_top
ring_mixed_s2.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s2.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_mixed_s3
ring_mixed_s3.files := $(RING_FILES)
ring_mixed_s3.top := tb_top
ring_mixed_s3.seed := 3
ring_mixed_s3.random_init := cm_top
ring_mixed_s3.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s3.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_mixed_s4
ring_mixed_s4.files := $(RING_FILES)
ring_mixed_s4.top := tb_top
ring_mixed_s4.seed := 4
ring_mixed_s4.random_init := cm_top
ring_mixed_s4.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s4.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_mixed_s5
ring_mixed_s5.files := $(RING_FILES)
ring_mixed_s5.top := tb_top
ring_mixed_s5.seed := 5
ring_mixed_s5.random_init := cm_top
ring_mixed_s5.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s5.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_mixed_s6
ring_mixed_s6.files := $(RING_FILES)
ring_mixed_s6.top := tb_top
ring_mixed_s6.seed := 6
ring_mixed_s6.random_init := cm_top
ring_mixed_s6.args := +TEST=ring_mixed +RUN_CYCLES=150000 +MAX_CYCLES=320000
ring_mixed_s6.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_throughput
ring_throughput.files := $(RING_FILES)
ring_throughput.top := tb_top
ring_throughput.seed := 44
ring_throughput.args := +TEST=ring_throughput +MAX_CYCLES=260000
ring_throughput.post := $(RING_CHECK) --min-blocks 600

TESTS += msix_table
msix_table.files := $(RING_FILES)
msix_table.top := tb_top
msix_table.seed := 45
msix_table.args := +TEST=msix_table +MAX_CYCLES=200000
msix_table.post := $(RING_CHECK) --min-blocks 4

TESTS += ring_ded
ring_ded.files := $(RING_FILES)
ring_ded.top := tb_top
ring_ded.seed := 46
ring_ded.args := +TEST=ring_ded +MAX_CYCLES=150000
ring_ded.post := $(RING_CHECK) --min-blocks 20

TESTS += ring_min_cap
ring_min_cap.files := $(RING_FILES)
ring_min_cap.top := tb_top
ring_min_cap.seed := 47
ring_min_cap.args := +TEST=ring_min_cap +MAX_CYCLES=150000
ring_min_cap.post := $(RING_CHECK) --min-blocks 60

TESTS += ring_zeroize
ring_zeroize.files := $(RING_FILES)
ring_zeroize.top := tb_top
ring_zeroize.seed := 48
ring_zeroize.args := +TEST=ring_zeroize +MAX_CYCLES=200000
ring_zeroize.post := $(RING_CHECK) --min-blocks 30

TESTS += ring_stress
ring_stress.files := $(RING_FILES)
ring_stress.top := tb_top
ring_stress.seed := 49
ring_stress.random_init := cm_top
ring_stress.args := +TEST=ring_stress +MAX_CYCLES=300000
ring_stress.post := $(RING_CHECK) --min-blocks 300

TESTS += ring_wb_drop
ring_wb_drop.files := $(RING_FILES)
ring_wb_drop.top := tb_top
ring_wb_drop.seed := 50
ring_wb_drop.args := +TEST=ring_wb_drop +MAX_CYCLES=300000
ring_wb_drop.post := $(RING_CHECK) --min-blocks 100

TESTS += ring_wb_count
ring_wb_count.files := $(RING_FILES)
ring_wb_count.top := tb_top
ring_wb_count.seed := 51
ring_wb_count.args := +TEST=ring_wb_count +MAX_CYCLES=340000
ring_wb_count.post := $(RING_CHECK) --min-blocks 100

TESTS += ring_reenable_taken
ring_reenable_taken.files := $(RING_FILES)
ring_reenable_taken.top := tb_top
ring_reenable_taken.seed := 52
ring_reenable_taken.args := +TEST=ring_reenable_taken +MAX_CYCLES=150000
ring_reenable_taken.post := $(RING_CHECK) --min-blocks 8

TESTS += ring_doorbell_at_enable
ring_doorbell_at_enable.files := $(RING_FILES)
ring_doorbell_at_enable.top := tb_top
ring_doorbell_at_enable.seed := 53
ring_doorbell_at_enable.args := +TEST=ring_doorbell_at_enable +MAX_CYCLES=150000
ring_doorbell_at_enable.post := $(RING_CHECK) --min-blocks 0
