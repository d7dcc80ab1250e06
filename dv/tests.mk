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
# C++ compile jobs of one build; each can take 2 GB
TB_BUILD_JOBS ?= 2
# Run TB_JOBS tests at a time, longest first by the times that the last run kept in TB_DIR, or by
# TB_TIMES when TB_DIR has none yet
TB_JOBS ?= 1
TB_TIMES ?= dv/tests/times.txt
TB_SVA := $(wildcard $(TB_RTL_ROOT)/formal/sby/sva.f)
TB_COVERAGE ?=
# Defines for the RTL, for example BSP_ASAP7_MACROS for the macro tiles that are taped out
TB_DEFINES ?=
# Start every flop, array and RAM word from random values chosen by the test's seed, so that
# control state that is not reset shows up. Set TB_RANDOM_INIT empty for the all-zero start
TB_RANDOM_INIT ?= 1
TB_INIT_SOURCES := $(if $(TB_RANDOM_INIT),dv/tb/bsp_tb_init_pkg.sv dv/tb/bsp_tb_init_fakeram.sv \
  dv/tb/bsp_tb_init_fakeregfile.sv dv/tb/bsp_tb_init_ram_1p.sv dv/tb/bsp_tb_init_ram_1r1w.sv \
  dv/tb/bsp_tb_init_reset.sv dv/tb/bsp_tb_init_bind.sv dv/tb/bsp_tb_init.vlt)
TB_INIT_FLAGS := --x-assign unique --x-initial unique
TB_FLAGS := --binary --timing --assert --build-jobs $(TB_BUILD_JOBS) -j $(TB_BUILD_JOBS) --timescale 1ps/1ps \
  --output-split 20000 --output-split-cfuncs 20000 \
  --top-module bsp_tb_top -Wno-fatal --MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=-O0" -CFLAGS "-I$(CURDIR)/sw/include" \
  $(if $(TB_REF),+define+BSP_REF_MODEL) $(addprefix +define+,$(TB_DEFINES)) $(addprefix -y ,$(wildcard $(TB_RTL_ROOT)/rtl/*/)) \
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
TB_OPTIONS := opt=$(TB_OPT) coverage=$(TB_COVERAGE) random_init=$(TB_RANDOM_INIT) defines=$(TB_DEFINES)
$(TB_DIR)/options.txt: FORCE
	@mkdir -p $(TB_DIR)
	@[ "$$(cat $@ 2>/dev/null)" = "$(TB_OPTIONS)" ] || echo "$(TB_OPTIONS)" > $@

.PHONY: FORCE
FORCE:

tb-build: $(TB_BIN)

# Run every listed test; known issues are reported but do not fail the target. A coverage build
# also writes one data file per test into $(TB_DIR)/coverage. Each worker takes the next test
# from the queue, so the workers finish together. Tests without a known time go first
TB_QUEUE := $(TB_DIR)/queue.txt
TB_RESULTS := $(TB_DIR)/results.txt
TB_LAST_TIMES := $(firstword $(wildcard $(TB_DIR)/times.txt) $(wildcard $(TB_TIMES)))

# Run one test, given its name and seed, and print its result line with its wall time
define TB_RUN_ONE
name=$$1; test_seed=$$2; \
log=$(TB_DIR)/logs/$$name.$$test_seed.log; \
echo "Running $$name (seed $$test_seed)"; \
start=$$(date +%s.%N); \
$(TB_BIN) +TEST=$$name +SEED=$$test_seed \
  $(if $(TB_COVERAGE),+verilator+coverage+file+$(TB_DIR)/coverage/$$name.$$test_seed.dat) \
  $(if $(TB_RANDOM_INIT),+verilator+seed+$$test_seed +verilator+rand+reset+2) \
  > $$log 2>&1 < /dev/null; \
seconds=$$(echo "$$start $$(date +%s.%N)" | awk '{ printf "%.1f", $$2 - $$1 }'); \
echo "$$name $$test_seed $$seconds" >> $(TB_DIR)/times.new; \
if grep -q "^PASS $$name\$$" $$log; then \
  echo "PASS $$name ($$seconds s)"; echo pass >> $(TB_RESULTS); \
else \
  reason=$$(grep -m1 "^FAIL $$name" $$log | sed "s/^FAIL $$name: //"); \
  [ -n "$$reason" ] || reason="no result line, simulation stopped ($$(grep -m1 -E 'Error|Assert' $$log))"; \
  if grep -q "^$$name\b" $(TB_KNOWN) 2>/dev/null; then \
    echo "FAIL $$name: $$reason (known issue, not counted, $$seconds s)"; echo known >> $(TB_RESULTS); \
  else \
    echo "FAIL $$name: $$reason ($$seconds s)"; echo fail >> $(TB_RESULTS); \
  fi; \
fi
endef
export TB_RUN_ONE

run: $(TB_BIN)
	@mkdir -p $(TB_DIR)/logs $(if $(TB_COVERAGE),$(TB_DIR)/coverage); \
	rm -f $(TB_RESULTS) $(TB_DIR)/times.new; \
	awk '$$1 == "" || $$1 ~ /^#/ { next } \
	  FILENAME != "$(TB_LIST)" { seconds[$$1 " " $$2] = $$3; next } \
	  { key = $$1 " " ($$2 == "" ? 1 : $$2); \
	    printf "%d %s %s\n", key in seconds ? 1 : 0, key in seconds ? seconds[key] : -NR, key }' \
	  $(TB_LAST_TIMES) $(TB_LIST) | sort -k1,1n -k2,2gr | cut -d' ' -f3- > $(TB_QUEUE); \
	echo "Running $$(wc -l < $(TB_QUEUE)) tests, $(TB_JOBS) at a time$(if $(TB_LAST_TIMES),, in the listed order)"; \
	xargs -r -P $(TB_JOBS) -L 1 sh -c "$$TB_RUN_ONE" sh < $(TB_QUEUE); \
	echo "Test time $$(awk '{ sum += $$3 } END { printf "%.1f", sum }' $(TB_DIR)/times.new) s in all"; \
	awk '$$1 !~ /^#/ && NF == 3 { seconds[$$1 " " $$2] = $$3 } \
	  END { for (key in seconds) print key, seconds[key] }' \
	  $(TB_LAST_TIMES) $(TB_DIR)/times.new | sort -k3,3gr > $(TB_DIR)/times.txt.tmp; \
	mv $(TB_DIR)/times.txt.tmp $(TB_DIR)/times.txt; \
	passed=$$(grep -c '^pass$$' $(TB_RESULTS)); \
	failed=$$(grep -c '^fail$$' $(TB_RESULTS)); \
	known=$$(grep -c '^known$$' $(TB_RESULTS)); \
	[ $$known -eq 0 ] || echo "$$known known issues failed and are not counted"; \
	missing=$$(( $$(wc -l < $(TB_QUEUE)) - passed - failed - known )); \
	[ $$missing -eq 0 ] || { echo "FAIL run: $$missing tests were not run"; failed=$$((failed + 1)); }; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
