# Unit layout, laypnr in place of openroad: make pnr-unit UNIT=cm_msix, make pnr

PNR_UNITS ?= cm_msix cm_ctl cm_txa cm_cnd cm_sfe cm_pool cm_hrt cm_atc cm_rxd cm_dma
PNR_DIR = $(BUILD)/pnr_$(1)
PNR_CORES ?= $(shell nproc)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-unit pnr-signoff

# Sign-off of a finished layout: one laypnr run per corner, each with that
# corner's Liberty alone, then the summary line
define pnr_signoff
for corner in WC BC; do \
  ( cd $(call PNR_DIR,$(1)) && SIGNOFF_CORNER=$$corner $(PNR_FLOW) UNIT=$(1) UNIT_NETLIST=$(BUILD)/synth_$(1)/$(1).v \
    run RUN_SCRIPT=$(ROOT)/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff_$$corner > signoff_$$corner.log 2>&1 ); \
done; \
python3 $(ROOT)/pnr/summary.py $(call PNR_DIR,$(1)) $(1) > $(call PNR_DIR,$(1))/summary.txt
endef

# The unit synthesis runs again first, so the layout follows the RTL
pnr-unit:
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) > /dev/null
	@rm -rf $(call PNR_DIR,$(UNIT)) && mkdir -p $(call PNR_DIR,$(UNIT))
	cd $(call PNR_DIR,$(UNIT)) && { time $(PNR_FLOW) UNIT=$(UNIT) UNIT_NETLIST=$(BUILD)/synth_$(UNIT)/$(UNIT).v ; } > flow.log 2>&1; \
	status=$$?; \
	$(call pnr_signoff,$(UNIT)) || status=1; \
	cat $(call PNR_DIR,$(UNIT))/summary.txt; \
	exit $$status

# The sign-off again on the layout in build/pnr_<unit>
pnr-signoff:
	$(call pnr_signoff,$(UNIT)); \
	status=$$?; \
	cat $(call PNR_DIR,$(UNIT))/summary.txt; \
	exit $$status

# Every unit runs even after a failure; the summary lists all of them
pnr:
	@mkdir -p $(BUILD)
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=1; \
	done; \
	cat $(foreach unit,$(PNR_UNITS),$(call PNR_DIR,$(unit))/summary.txt) > $(BUILD)/pnr_summary.txt 2>/dev/null; \
	cat $(BUILD)/pnr_summary.txt; \
	exit $$failed
