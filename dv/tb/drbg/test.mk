DRBG_FILES := rtl/cm_drbg_sim.f dv/tb/drbg/tb.f
DRBG_CHECK := python3 $(ROOT)/dv/scripts/drbg_check.py

# $(1) test, $(2) bench test, $(3) seed, $(4) watchdog, $(5) blocks the data check needs
define drbg_test
TESTS += drbg_$(1)
drbg_$(1).files := $(DRBG_FILES)
drbg_$(1).top := tb_drbg
drbg_$(1).seed := $(3)
drbg_$(1).args := +TEST=$(2) +MAX_CYCLES=$(4)
drbg_$(1).post := $(DRBG_CHECK) --min-blocks $(5)
endef

$(eval $(call drbg_test,commands,commands,101,60000,300))
$(eval $(call drbg_test,back_to_back,back_to_back,102,200000,3000))
$(eval $(call drbg_test,pred_res,pred_res,103,60000,60))
$(eval $(call drbg_test,busy,busy,104,60000,250))
$(eval $(call drbg_test,seed_late,seed_late,105,60000,15))
$(eval $(call drbg_test,seed_fail,seed_fail,106,80000,25))
$(eval $(call drbg_test,ded,ded,107,60000,14))
$(eval $(call drbg_test,flr,flr,108,120000,500))
$(eval $(call drbg_test,reset,reset,109,60000,200))
$(eval $(call drbg_test,kat,kat,110,60000,8))
$(eval $(call drbg_test,kat_fail,kat_fail,111,60000,2))
$(eval $(call drbg_test,random_s1,random,1,400000,5000))
$(eval $(call drbg_test,random_s2,random,2,400000,5000))
$(eval $(call drbg_test,random_s3,random,3,400000,5000))
$(eval $(call drbg_test,throughput,throughput,121,300000,150000))
$(eval $(call drbg_test,single,single,122,120000,40000))
$(eval $(call drbg_test,latency,latency,123,60000,1000))
$(eval $(call drbg_test,fair,fair,124,200000,20000))
$(eval $(call drbg_test,flr_bound,flr_bound,125,150000,500))

drbg_random_s2.random_init := cm_drbg
