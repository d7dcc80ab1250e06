# Formal proofs

BSP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FORMAL_DIR := $(BSP_ROOT)/formal/sby
FORMAL_OUT ?= $(BSP_ROOT)/build/formal

# Proof file and task, in the order they run
FORMAL_RUNS := xlat_barrier:prove xlat_barrier:cover xlat_walk:bmc xlat_walk:cover \
  cpl_tags:bmc cpl_tags:cover cpl_lines:bmc cpl_lines:cover cpl_unit:bmc cpl_unit:cover

.PHONY: formal

# A run that fails, times out or errors counts as failed
formal:
	@mkdir -p $(FORMAL_OUT)
	@passed=0; failed=0; \
	for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; task=$${run##*:}; \
	  echo "formal: $$proof $$task running"; \
	  if (cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/$${proof}_$$task \
	      $$proof.sby $$task > $(FORMAL_OUT)/$${proof}_$$task.log 2>&1); then \
	    echo "PASS $$proof $$task"; passed=$$((passed + 1)); \
	  else \
	    echo "FAIL $$proof $$task (see $(FORMAL_OUT)/$${proof}_$$task.log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
