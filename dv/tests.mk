# Top-level testbench

TB_DIR := build/tb
TB_RTL_ROOT ?= $(CURDIR)
TB_BIN := $(TB_DIR)/obj/Vbsp_tb_top
TB_LIST := dv/tests/list.txt
TB_KNOWN := dv/known_issues.txt
TB_REF := $(wildcard dv/model/bsp_ref_pkg.sv)
TB_SOURCES := dv/model/bsp_mem_pkg.sv $(TB_REF) dv/tb/bsp_tb_pkg.sv dv/tb/bsp_host_bfm.sv \
  dv/tb/bsp_mmio_bfm.sv dv/tb/bsp_sideband_bfm.sv dv/tb/bsp_axi_mem.sv dv/tests/bsp_tests.sv \
  dv/tb/bsp_tb_top.sv dv/tb/bsp_dpi.c
TB_OPT ?= -O1
# Run every TB_SHARDS-th listed test, starting at TB_SHARD
TB_SHARDS ?= 1
TB_SHARD ?= 0
TB_SVA := $(wildcard $(TB_RTL_ROOT)/formal/sby/sva.f)
TB_COVERAGE ?=
# Start every flop, array and RAM word from random values chosen by the test's seed, so that
# control state that is not reset shows up. Set TB_RANDOM_INIT empty for the all-zero start
TB_RANDOM_INIT ?= 1
TB_INIT_SOURCES := $(if $(TB_RANDOM_INIT),dv/tb/bsp_tb_init_pkg.sv dv/tb/bsp_tb_init_fakeram.sv \
  dv/tb/bsp_tb_init_fakeregfile.sv dv/tb/bsp_tb_init_ram_1p.sv dv/tb/bsp_tb_init_ram_1r1w.sv \
  dv/tb/bsp_tb_init_reset.sv dv/tb/bsp_tb_init_bind.sv dv/tb/bsp_tb_init.vlt)
TB_INIT_FLAGS := --x-assign unique --x-initial unique
TB_FLAGS := --binary --timing --assert --build-jobs 2 -j 2 --timescale 1ps/1ps \
  --output-split 20000 --output-split-cfuncs 20000 \
  --top-module bsp_tb_top -Wno-fatal --MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0" -CFLAGS "-I$(CURDIR)/sw/include" \
  $(if $(TB_REF),+define+BSP_REF_MODEL) $(addprefix -y ,$(wildcard $(TB_RTL_ROOT)/rtl/*/)) \
  $(if $(TB_COVERAGE),--coverage-line --coverage-user) \
  $(if $(TB_RANDOM_INIT),$(TB_INIT_FLAGS))

.PHONY: tb-build run

TB_F := $(TB_DIR)/bsp_ep.f

# Add any unit package that the file list does not name yet, right after the shared package
$(TB_F): $(TB_RTL_ROOT)/rtl/bsp_ep.f
	@mkdir -p $(TB_DIR)
	@extra=$$(for p in $(TB_RTL_ROOT)/rtl/*/bsp_*_pkg.sv; do \
	  grep -q "$$(basename $$p)" $< || echo "$$p"; done); \
	awk -v extra="$$extra" '{ print } /rtl\/pkg\/bsp_pkg.sv/ && extra != "" { print extra }' $< > $@

# Bind the SVA forms of the proofs when the tree has them (planted-fault copies do not)
$(TB_BIN): $(TB_SOURCES) $(TB_INIT_SOURCES) $(wildcard dv/tests/bsp_tests_*.sv) $(TB_F) \
  $(wildcard $(TB_RTL_ROOT)/rtl/*/*.sv) $(TB_SVA) $(wildcard $(TB_RTL_ROOT)/formal/sby/*_sva.sv) $(TB_DIR)/options.txt
	@echo "Building the testbench in $(TB_DIR)$(if $(TB_COVERAGE), with line and cover point coverage)"
	@echo "Initial state: $(if $(TB_RANDOM_INIT),random per seed,all zero)"
	@$(if $(TB_SVA),echo "Binding the SVA forms of the proofs",echo "Building without the SVA forms of the proofs: no formal/sby/sva.f in $(TB_RTL_ROOT)")
	@mkdir -p $(TB_DIR)
	BSP_ROOT=$(TB_RTL_ROOT) verilator $(TB_FLAGS) -Mdir $(TB_DIR)/obj -f $(TB_F) $(if $(TB_SVA),-f $(TB_SVA)) $(TB_SOURCES) \
	  $(TB_INIT_SOURCES) \
	  > $(TB_DIR)/build.log 2>&1 || (tail -40 $(TB_DIR)/build.log; exit 1)

# Rebuild when the optimization, coverage or initial-state choice changes
TB_OPTIONS := opt=$(TB_OPT) coverage=$(TB_COVERAGE) random_init=$(TB_RANDOM_INIT)
$(TB_DIR)/options.txt: FORCE
	@mkdir -p $(TB_DIR)
	@[ "$$(cat $@ 2>/dev/null)" = "$(TB_OPTIONS)" ] || echo "$(TB_OPTIONS)" > $@

.PHONY: FORCE
FORCE:

tb-build: $(TB_BIN)

# Run every listed test; known issues are reported but do not fail the target. A coverage build
# also writes one data file per test into $(TB_DIR)/coverage
run: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs $(if $(TB_COVERAGE),$(TB_DIR)/coverage); \
	passed=0; failed=0; known=0; \
	index=0; \
	while read -r name test_seed; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  index=$$((index + 1)); \
	  [ $$(( (index - 1) % $(TB_SHARDS) )) -eq $(TB_SHARD) ] || continue; \
	  log=$(TB_DIR)/logs/$$name.$${test_seed:-1}.log; \
	  echo "Running $$name (seed $${test_seed:-1})"; \
	  $(TB_BIN) +TEST=$$name +SEED=$${test_seed:-1} \
	    $(if $(TB_COVERAGE),+verilator+coverage+file+$(TB_DIR)/coverage/$$name.$${test_seed:-1}.dat) \
	    $(if $(TB_RANDOM_INIT),+verilator+seed+$${test_seed:-1} +verilator+rand+reset+2) \
	    > $$log 2>&1 < /dev/null; \
	  if grep -q "^PASS $$name\$$" $$log; then \
	    echo "PASS $$name"; passed=$$((passed + 1)); \
	  else \
	    reason=$$(grep -m1 "^FAIL $$name" $$log | sed "s/^FAIL $$name: //"); \
	    [ -n "$$reason" ] || reason="no result line, simulation stopped ($$(grep -m1 -E 'Error|Assert' $$log))"; \
	    if grep -q "^$$name\b" $(TB_KNOWN) 2>/dev/null; then \
	      echo "FAIL $$name: $$reason (known issue, not counted)"; known=$$((known + 1)); \
	    else \
	      echo "FAIL $$name: $$reason"; failed=$$((failed + 1)); \
	    fi; \
	  fi; \
	done < $(TB_LIST); \
	[ $$known -eq 0 ] || echo "$$known known issues failed and are not counted"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
