# Bowsprit endpoint build

BSP_ROOT := $(abspath .)
export BSP_ROOT
BUILD := $(BSP_ROOT)/build
RTL_F := $(BSP_ROOT)/rtl/bsp_ep.f
VLT := $(BSP_ROOT)/rtl/lint/verilator.vlt
export TMPDIR := /tmp

.PHONY: all lint elab test model synth clean

all: lint elab test

# Verilator and slang on the full-size and reduced-size builds
lint:
	@echo "lint: verilator, full size"
	verilator --lint-only -Wall $(VLT) -f $(RTL_F) --top-module bsp_ep
	@echo "lint: verilator, reduced size"
	verilator --lint-only -Wall -DBSP_SMALL $(VLT) -f $(RTL_F) --top-module bsp_ep
	@echo "lint: slang, full size"
	slang -q -f $(RTL_F) --top bsp_ep
	@echo "lint: slang, reduced size"
	slang -q -DBSP_SMALL -f $(RTL_F) --top bsp_ep
	@echo "lint: clean"

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang, full size"
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: clean"

test:
	@scripts/run_tests.sh

model:
	@$(MAKE) -f formal/murphi/model.mk model

clean:
	rm -rf $(BUILD)

# Synthesis and timing at the slow corner, full size
SYN_WORK := $(BUILD)/syn
synth:
	@mkdir -p $(SYN_WORK)
	@echo "synth: OpenROAD flow synthesis, ASAP7, full size"
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(BSP_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) NUM_CORES=$$(nproc) synth
	@echo "synth: timing before placement"
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(BSP_ROOT)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) NUM_CORES=$$(nproc) floorplan
	scripts/synth_report.sh $(SYN_WORK)
