# Gate-level runs (Poppy) on the netlist of make synth: make gl

GL_NETLIST = $(BUILD)/synth_cm_top/cm_top.v
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/*_RVT_*.v) $(GL_CELL_DIR)/empty.v
GL_FILES = -F $(ROOT)/dv/tb/gl/tb.f $(ROOT)/rtl/sim/fakeram7_2048x39.v $(addprefix -v ,$(GL_CELLS)) $(GL_NETLIST)
GL_SIM = $(SIM) $(SIM_OPTS) -nospecify $(GL_FILES)
GL_BLOCKS ?= 20
GL_SEED ?= 11

.PHONY: gl gl-reset gl-first-proof

gl: gl-reset gl-first-proof

$(GL_NETLIST):
	$(MAKE) synth-unit UNIT=cm_top

# From X: control outputs low in reset and known after it
gl-reset: $(GL_NETLIST)
	@rm -rf $(BUILD)/gl_reset && mkdir -p $(BUILD)/gl_reset
	set -o pipefail; cd $(BUILD)/gl_reset && $(GL_SIM) --top tb_gl_reset --seed $(GL_SEED) 2>&1 | tee sim.log

# The first-proof test of the top-level bench, judged by the same model
gl-first-proof: $(GL_NETLIST)
	@rm -rf $(BUILD)/gl_first_proof && mkdir -p $(BUILD)/gl_first_proof
	set -o pipefail; cd $(BUILD)/gl_first_proof && $(GL_SIM) --top tb_top --seed $(GL_SEED) +TEST=first_proof +BLOCKS=$(GL_BLOCKS) +MAX_CYCLES=120000 2>&1 | tee sim.log
	cd $(BUILD)/gl_first_proof && python3 $(ROOT)/dv/scripts/check_entropy.py --min-blocks $(GL_BLOCKS)
