INTEG_FILES := rtl/cm_top_sim.f rtl/cm_drbg_sim.f dv/tb/integ/tb.f
INTEG_CHECK := python3 $(ROOT)/dv/scripts/check_entropy.py --expect integ_expect.txt --min-blocks 1 \
  && python3 $(ROOT)/dv/scripts/drbg_check.py

# $(1) test, $(2) seed, $(3) watchdog, $(4) blocks the CTR_DRBG check needs
define integ_test
TESTS += integ_$(1)
integ_$(1).files := $(INTEG_FILES)
integ_$(1).top := tb_top
integ_$(1).seed := $(2)
integ_$(1).args := +TEST=$(1) +MAX_CYCLES=$(3)
integ_$(1).post := $(INTEG_CHECK) --min-blocks $(4)
endef

$(eval $(call integ_test,seed_owner,201,320000,1000))
$(eval $(call integ_test,low_weight,202,400000,16))
$(eval $(call integ_test,ring_cap2,203,200000,20))
$(eval $(call integ_test,throughput,204,400000,1000))
