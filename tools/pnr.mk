# Unit layout, laypnr in place of openroad: make pnr-unit UNIT=cm_msix, make pnr

PNR_UNITS ?= cm_msix cm_ctl cm_txa cm_cnd cm_sfe cm_pool cm_hrt cm_atc cm_rxd cm_dma
PNR_DIR = $(BUILD)/pnr_$(1)
PNR_CORES ?= $(shell nproc)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-unit

# The unit synthesis runs again first, so the layout follows the RTL
pnr-unit:
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) > /dev/null
	@rm -rf $(call PNR_DIR,$(UNIT)) && mkdir -p $(call PNR_DIR,$(UNIT))
	cd $(call PNR_DIR,$(UNIT)) && { time $(PNR_FLOW) UNIT=$(UNIT) UNIT_NETLIST=$(BUILD)/synth_$(UNIT)/$(UNIT).v ; } > flow.log 2>&1; \
	status=$$?; \
	cd $(call PNR_DIR,$(UNIT)) && $(PNR_FLOW) UNIT=$(UNIT) UNIT_NETLIST=$(BUILD)/synth_$(UNIT)/$(UNIT).v \
	  run RUN_SCRIPT=$(ROOT)/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff > signoff.log 2>&1; \
	python3 $(ROOT)/pnr/summary.py $(call PNR_DIR,$(UNIT)) $(UNIT) > $(call PNR_DIR,$(UNIT))/summary.txt || status=1; \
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
