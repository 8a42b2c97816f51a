HEALTH_FILES := rtl/cm_top_sim.f dv/tb/health/tb.f
HEALTH_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect health_expect.txt

TESTS += hl_quarantine
hl_quarantine.files := $(HEALTH_FILES)
hl_quarantine.top := tb_top
hl_quarantine.seed := 61
hl_quarantine.args := +TEST=hl_quarantine +MAX_CYCLES=200000
hl_quarantine.post := $(HEALTH_CHECK) --min-blocks 60

TESTS += hl_all_failed
hl_all_failed.files := $(HEALTH_FILES)
hl_all_failed.top := tb_top
hl_all_failed.seed := 62
hl_all_failed.args := +TEST=hl_all_failed +MAX_CYCLES=200000
hl_all_failed.post := $(HEALTH_CHECK) --min-blocks 20

TESTS += hl_kat
hl_kat.files := $(HEALTH_FILES)
hl_kat.top := tb_top
hl_kat.seed := 63
hl_kat.args := +TEST=hl_kat +MAX_CYCLES=150000
hl_kat.post := $(HEALTH_CHECK) --min-blocks 10

TESTS += hl_errors
hl_errors.files := $(HEALTH_FILES)
hl_errors.top := tb_top
hl_errors.seed := 64
hl_errors.args := +TEST=hl_errors +MAX_CYCLES=100000
hl_errors.post := $(HEALTH_CHECK) --min-blocks 3

TESTS += hl_stats
hl_stats.files := $(HEALTH_FILES)
hl_stats.top := tb_top
hl_stats.seed := 65
hl_stats.args := +TEST=hl_stats +MAX_CYCLES=200000
hl_stats.post := $(HEALTH_CHECK) --min-blocks 40

TESTS += hl_master_off
hl_master_off.files := $(HEALTH_FILES)
hl_master_off.top := tb_top
hl_master_off.seed := 66
hl_master_off.args := +TEST=hl_master_off +MAX_CYCLES=100000
hl_master_off.post := $(HEALTH_CHECK) --min-blocks 3
