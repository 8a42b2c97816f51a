# Unit synthesis (gatesyn): make synth-unit UNIT=cm_cnd
# The file list is rtl/<unit without cm_>.f; every unit uses syn/unit.sdc.

UNIT ?= cm_cnd
SYNTH_UNIT_DIR = $(BUILD)/synth_$(UNIT)
SYNTH_UNIT_LIST = $(firstword $(wildcard $(ROOT)/rtl/$(UNIT).f) $(ROOT)/rtl/$(patsubst cm_%,%,$(UNIT)).f)

.PHONY: synth-unit

synth-unit:
	@rm -rf $(SYNTH_UNIT_DIR) && mkdir -p $(SYNTH_UNIT_DIR)
	set -o pipefail; cd $(SYNTH_UNIT_DIR) && SYNTH_AIM=$(SYNTH_AIM) $(SYNTH) $(ROOT)/tools/synth_unit.tcl $(UNIT) $(SYNTH_UNIT_LIST) $(ROOT)/syn/unit.sdc $(SYNTH_UNIT_DIR) 2>&1 | tee synth.log
	@echo "worst path: $(SYNTH_UNIT_DIR)/worst_path.txt"

# Whole design at full size: worst path, estimate, area and the worst slack of
# each unit. Synthesis aims at 92 % of the period here, because its estimate
# and the timing report of the whole design part by up to about 100 ps, and
# the report also charges the clock uncertainty of the constraints.
.PHONY: synth

synth:
	$(MAKE) synth-unit UNIT=cm_top SYNTH_AIM=0.92
	python3 $(ROOT)/tools/unit_slack.py $(BUILD)/synth_cm_top/endpoints_all.txt | tee $(BUILD)/synth_cm_top/unit_slack.txt

# The CTR_DRBG engine at full size, a top level of its own
.PHONY: synth-drbg

synth-drbg:
	$(MAKE) synth-unit UNIT=cm_drbg SYNTH_AIM=0.95
	python3 $(ROOT)/tools/unit_slack.py $(BUILD)/synth_cm_drbg/endpoints_all.txt | tee $(BUILD)/synth_cm_drbg/unit_slack.txt
