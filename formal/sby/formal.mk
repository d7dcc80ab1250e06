# Formal proofs

FORMAL_MK := $(lastword $(MAKEFILE_LIST))
BSP_ROOT ?= $(abspath $(dir $(FORMAL_MK))/../..)
FORMAL_DIR := $(BSP_ROOT)/formal/sby
FORMAL_OUT ?= $(BSP_ROOT)/build/formal
FORMAL_CI ?=
FORMAL_LIMIT ?= 3600

# Proof file and task, longest first
ifeq ($(FORMAL_CI),1)
FORMAL_RUNS := cpl_tags:ci cpl_lines:ci xlat_barrier:prove cpl_lines:cover cpl_tags:cover \
  xlat_barrier:cover
FORMAL_JOBS ?= 2
else
FORMAL_RUNS := xlat_walk:bmc cpl_unit:bmc cpl_lines:bmc xlat_walk:cover cpl_unit:cover \
  cpl_tags:bmc xlat_barrier:prove cpl_tags:cover cpl_lines:cover xlat_barrier:cover
FORMAL_JOBS ?= 1
endif

FORMAL_RESULTS := $(foreach run,$(FORMAL_RUNS),$(FORMAL_OUT)/$(subst :,.,$(run)).result)

.PHONY: formal formal-runs

# A run that fails, times out or errors counts as failed
formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_RESULTS)
	@echo "formal: $(words $(FORMAL_RUNS)) runs, $(FORMAL_JOBS) at a time"
	@start=$$(date +%s); \
	$(MAKE) -s --no-print-directory -f $(FORMAL_MK) -j$(FORMAL_JOBS) -k formal-runs \
	  BSP_ROOT=$(BSP_ROOT) FORMAL_OUT=$(FORMAL_OUT) FORMAL_CI=$(FORMAL_CI) \
	  FORMAL_LIMIT=$(FORMAL_LIMIT); \
	passed=$$(cat $(FORMAL_RESULTS) 2>/dev/null | grep -c '^PASS'); \
	total=$(words $(FORMAL_RUNS)); \
	echo "formal: finished in $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$((total - passed)) failed"; \
	test $$passed -eq $$total

formal-runs: $(FORMAL_RESULTS)

# Print the bound of each run from the task's own options
$(FORMAL_OUT)/%.result:
	@proof=$(basename $*); task=$(subst .,,$(suffix $*)); \
	config=$$(cd $(FORMAL_DIR) && sby --dumpcfg $$proof.sby $$task); \
	mode=$$(echo "$$config" | awk '$$1 == "mode" { print $$2 }'); \
	depth=$$(echo "$$config" | awk '$$1 == "depth" { print $$2 }'); \
	case $$mode in \
	  prove) bound="unbounded proof" ;; \
	  cover) bound="cover to depth $${depth:-20}" ;; \
	  *) bound="$$mode to depth $${depth:-20}" ;; \
	esac; \
	echo "formal: $$proof $$task running, $$bound"; \
	start=$$(date +%s); \
	(cd $(FORMAL_DIR) && TMPDIR=/tmp timeout -s INT -k 120 $(FORMAL_LIMIT) \
	  sby -f -d $(FORMAL_OUT)/$${proof}_$$task $$proof.sby $$task \
	  > $(FORMAL_OUT)/$${proof}_$$task.log 2>&1); \
	status=$$?; \
	took="$$(( $$(date +%s) - start )) s"; \
	if [ $$status -eq 0 ]; then \
	  result="PASS $$proof $$task, $$bound, $$took"; \
	elif [ $$status -eq 124 ]; then \
	  result="FAIL $$proof $$task, $$bound, stopped at the $(FORMAL_LIMIT) s limit (see $(FORMAL_OUT)/$${proof}_$$task.log)"; \
	else \
	  result="FAIL $$proof $$task, $$bound, $$took (see $(FORMAL_OUT)/$${proof}_$$task.log)"; \
	fi; \
	echo "$$result" | tee $@
