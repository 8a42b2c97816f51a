SFE_PRE := python3 $(ROOT)/dv/scripts/health_latency.py --out health_bounds.txt
SFE_POST := python3 $(ROOT)/dv/tb/sfe/check_windows.py .

define sfe_test
TESTS += sfe_$(1)
sfe_$(1).files := rtl/sfe.f dv/tb/sfe/tb.f
sfe_$(1).top := tb_sfe
sfe_$(1).args := +TEST=$(1)
sfe_$(1).pre := $(SFE_PRE)
sfe_$(1).post := $(SFE_POST)
endef

$(foreach t,basic faults recover fail_recover full reset,$(eval $(call sfe_test,$(t))))

sfe_basic.random_init := cm_sfe

# The cutoffs in the include are recomputed before the boundary test runs
TESTS += sfe_cutoffs
sfe_cutoffs.files := rtl/sfe.f dv/tb/sfe/tb.f
sfe_cutoffs.top := tb_sfe
sfe_cutoffs.args := +TEST=cutoffs
sfe_cutoffs.pre := python3 $(ROOT)/dv/scripts/gen_health_cutoffs.py --check $(ROOT)/rtl/include/cm_health.vh && $(SFE_PRE)
sfe_cutoffs.post := $(SFE_POST)

# On this seed the reset catches a healthy window inside the conditioner
TESTS += sfe_reset_s3
sfe_reset_s3.files := rtl/sfe.f dv/tb/sfe/tb.f
sfe_reset_s3.top := tb_sfe
sfe_reset_s3.seed := 3
sfe_reset_s3.args := +TEST=reset
sfe_reset_s3.pre := $(SFE_PRE)
sfe_reset_s3.post := $(SFE_POST)
