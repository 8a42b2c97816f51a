PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# UNIT and UNIT_NETLIST come from the make command line
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(PNR_DIR)/constraint.sdc

# CORNERS
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The pool keeps its nine SRAM banks as macros
ifeq ($(UNIT),cm_pool)
export ADDITIONAL_LEFS += $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export CORE_UTILIZATION = 35
endif
