# Unit netlists against their RTL (eqcheck): make equiv, make equiv-routed

EQCHECK_UNITS := cm_sfe cm_cnd cm_pool cm_hrt cm_rxd cm_ctl cm_txa cm_dma cm_msix cm_atc
EQCHECK_WALL ?= 1800
EQCHECK_DIR = $(BUILD)/eqcheck_$(1)
EQCHECK_ROUTED_DIR = $(BUILD)/eqcheck_routed_$(1)
EQCHECK_ROUTED = $(BUILD)/pnr_$(1)/results/asap7/$(1)/base/6_final.v

.PHONY: equiv equiv-unit equiv-routed equiv-routed-unit

equiv-unit:
	bash $(ROOT)/tools/eqcheck_unit.sh $(ROOT) $(UNIT) $(call EQCHECK_DIR,$(UNIT)) $(EQCHECK_WALL)

# Every unit runs even after a failure; the summary lists all verdicts
equiv:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/eqcheck_summary.txt
	@failed=0; \
	for unit in $(EQCHECK_UNITS); do \
	  bash $(ROOT)/tools/eqcheck_unit.sh $(ROOT) $$unit $(call EQCHECK_DIR,$$unit) $(EQCHECK_WALL) || failed=1; \
	  cat $(call EQCHECK_DIR,$$unit)/verdict.txt >> $(BUILD)/eqcheck_summary.txt 2>/dev/null \
	    || echo "$$unit stopped before the proof" >> $(BUILD)/eqcheck_summary.txt; \
	done; \
	cat $(BUILD)/eqcheck_summary.txt; \
	exit $$failed

equiv-routed-unit:
	bash $(ROOT)/tools/eqcheck_unit.sh $(ROOT) $(UNIT) $(call EQCHECK_ROUTED_DIR,$(UNIT)) $(EQCHECK_WALL) $(call EQCHECK_ROUTED,$(UNIT))

equiv-routed:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/eqcheck_routed_summary.txt
	@failed=0; \
	for unit in $(EQCHECK_UNITS); do \
	  bash $(ROOT)/tools/eqcheck_unit.sh $(ROOT) $$unit $(call EQCHECK_ROUTED_DIR,$$unit) $(EQCHECK_WALL) $(call EQCHECK_ROUTED,$$unit) || failed=1; \
	  cat $(call EQCHECK_ROUTED_DIR,$$unit)/verdict.txt >> $(BUILD)/eqcheck_routed_summary.txt 2>/dev/null \
	    || echo "$$unit stopped before the proof" >> $(BUILD)/eqcheck_routed_summary.txt; \
	done; \
	cat $(BUILD)/eqcheck_routed_summary.txt; \
	exit $$failed
