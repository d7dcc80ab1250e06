# Bowsprit endpoint build

BSP_ROOT := $(abspath .)
export BSP_ROOT
BUILD := $(BSP_ROOT)/build
RTL_F := $(BSP_ROOT)/rtl/bsp_ep.f
VLT := $(BSP_ROOT)/rtl/lint/verilator.vlt
export TMPDIR := /tmp

.PHONY: all lint elab test random model formal coverage mutants synth synth-stat pnr clean

all: lint elab test

# Verilator and slang on the full-size, macro-tile and reduced-size builds
MACROS_F := $(BSP_ROOT)/rtl/macros.f
lint:
	@echo "lint: verilator, full size"
	verilator --lint-only -Wall $(VLT) -f $(RTL_F) --top-module bsp_ep
	@echo "lint: verilator, full size on macro tiles"
	verilator --lint-only -Wall -DBSP_ASAP7_MACROS $(VLT) -f $(RTL_F) -f $(MACROS_F) --top-module bsp_ep
	@echo "lint: verilator, reduced size"
	verilator --lint-only -Wall -DBSP_SMALL $(VLT) -f $(RTL_F) --top-module bsp_ep
	@echo "lint: slang, full size"
	slang -q -f $(RTL_F) --top bsp_ep
	@echo "lint: slang, full size on macro tiles"
	slang -q -DBSP_ASAP7_MACROS -f $(RTL_F) -f $(MACROS_F) --top bsp_ep
	@echo "lint: slang, reduced size"
	slang -q -DBSP_SMALL -f $(RTL_F) --top bsp_ep
	@echo "lint: clean"

# Yosys elaboration, on flops and on macro tiles: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang, full size"
	yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang -DSYNTHESIS -f $(RTL_F) --top bsp_ep; script syn/elab.ys"
	@echo "elab: yosys read_slang, full size on macro tiles"
	yosys -q -l $(BUILD)/elab/yosys_macros.log \
	  -p "read_slang -DSYNTHESIS -DBSP_ASAP7_MACROS -f $(RTL_F) -f $(MACROS_F) --top bsp_ep; script syn/elab.ys"
	@echo "elab: clean"

test:
	@scripts/run_tests.sh

# More seeds of the mixed random test than CI runs, three at a time on one testbench build
RANDOM_SEEDS ?= $(shell seq 101 200)
RANDOM_JOBS ?= 3
RANDOM_DIR := $(BUILD)/random
random:
	@mkdir -p $(RANDOM_DIR)
	@for seed in $(RANDOM_SEEDS); do echo "test_random_mixed $$seed"; done > $(RANDOM_DIR)/list.txt
	@$(MAKE) -s -f dv/tests.mk tb-build TB_DIR=$(RANDOM_DIR)/tb
	@$(MAKE) -s -f dv/tests.mk run TB_DIR=$(RANDOM_DIR)/tb TB_LIST=$(RANDOM_DIR)/list.txt \
	  TB_JOBS=$(RANDOM_JOBS) > $(RANDOM_DIR)/run.log 2>&1; \
	for seed in $(RANDOM_SEEDS); do \
	  log=$(RANDOM_DIR)/tb/logs/test_random_mixed.$$seed.log; \
	  result=$$(grep -m1 -E '^(PASS|FAIL) ' $$log 2>/dev/null || echo "FAIL no result line"); \
	  echo "seed $$seed: $$result"; \
	done | tee $(RANDOM_DIR)/results.txt; \
	echo "$$(grep -c ': PASS' $(RANDOM_DIR)/results.txt) passed, $$(grep -c ': FAIL' $(RANDOM_DIR)/results.txt) failed"

model:
	@$(MAKE) -f formal/murphi/model.mk model

# SymbiYosys proofs at the reduced sizes
formal:
	@$(MAKE) -f formal/sby/formal.mk formal

# Line, branch and cover point coverage of the top-level tests against 90%
COVERAGE_ARGS ?=
coverage:
	@scripts/coverage.py $(COVERAGE_ARGS)

# Planted faults of dv/mutants.tsv, each on a copy of the tree, optionally for some units only
MUTANT_UNITS ?=
MUTANT_JOBS ?= 1
mutants:
	scripts/mutants.py run --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

clean:
	rm -rf $(BUILD)

# Synthesis and timing at the slow corner, full size or unit by unit
SYN_WORK := $(BUILD)/syn
SYN_CORES ?= 4
SYN_UNITS ?=
SYN_FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(BSP_ROOT)/syn/config.mk NUM_CORES=$(SYN_CORES)
synth:
	@mkdir -p $(SYN_WORK)
ifeq ($(SYN_UNITS),)
	@echo "synth: OpenROAD flow synthesis, ASAP7, full size"
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK) synth
	@echo "synth: timing of the synthesized netlist, slow corner"
	scripts/synth_report.sh $(SYN_WORK)
else
	@for unit in $(SYN_UNITS); do \
	  echo "synth: OpenROAD flow synthesis, ASAP7, bsp_$$unit"; \
	  $(SYN_FLOW) WORK_HOME=$(SYN_WORK)/$$unit DESIGN_NAME=bsp_$$unit DESIGN_NICKNAME=bsp_$$unit synth || exit 1; \
	  echo "synth: timing of bsp_$$unit, slow corner"; \
	  scripts/synth_report.sh $(SYN_WORK)/$$unit DESIGN_NAME=bsp_$$unit DESIGN_NICKNAME=bsp_$$unit || exit 1; \
	done
endif

# Cells and flop bits per unit from a generic Yosys pass
STAT_WORK ?= $(BUILD)/syn-stat
STAT_DEFINES ?=
STAT_TOP ?= bsp_ep
synth-stat:
	@mkdir -p $(STAT_WORK)
	@echo "synth-stat: yosys generic synthesis of $(STAT_TOP), one module per instance"
	STAT_DIR=$(STAT_WORK) STAT_DEFINES="$(STAT_DEFINES)" STAT_TOP=$(STAT_TOP) \
	  yosys -q -l $(STAT_WORK)/yosys.log -c syn/stat.tcl
	scripts/synth_stat.py $(STAT_WORK) $(STAT_TOP) | tee $(STAT_WORK)/stat.txt

# Place and route unit by unit at the reduced size, then check routing, DRC and slack
PNR_WORK := $(BUILD)/pnr
PNR_UNITS ?= regs func msix wr cpl sched xlat queue
PNR_CORES ?= 4
pnr:
	@mkdir -p $(PNR_WORK)
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: OpenROAD flow, ASAP7, bsp_$$unit at the reduced size"; \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(BSP_ROOT)/syn/config.mk NUM_CORES=$(PNR_CORES) \
	    WORK_HOME=$(PNR_WORK)/$$unit DESIGN_NAME=bsp_$$unit DESIGN_NICKNAME=bsp_$$unit \
	    BSP_SIZE_DEFINE="-D BSP_SMALL" finish > $(PNR_WORK)/$$unit.log 2>&1 \
	    || echo "pnr: the flow stopped for bsp_$$unit, see $(PNR_WORK)/$$unit.log"; \
	done
	scripts/pnr_check.py $(PNR_WORK) $(PNR_UNITS)
