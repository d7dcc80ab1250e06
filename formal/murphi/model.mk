# Murphi models, run outside CI

BSP_ROOT ?= $(abspath .)
MODEL_SRC := $(BSP_ROOT)/formal/murphi
MODEL_BUILD ?= $(BSP_ROOT)/build/murphi
MODEL_THREADS ?= 2
RUMUR ?= rumur
MODEL_CFLAGS := -O2 -mcx16
MODEL_RUMUR_FLAGS := --deadlock-detection stuck --threads $(MODEL_THREADS)

# Each variant turns one design rule off and must fail
MODEL_VARIANTS := bsp_tags_late bsp_inval_no_mark bsp_inval_no_retry bsp_inval_late_epoch \
  bsp_inval_lost_merge

.PHONY: model model-counterexamples

model: $(MODEL_BUILD)/bsp_tags $(MODEL_BUILD)/bsp_inval
	@for name in bsp_tags bsp_inval; do \
	  echo "model: $$name"; \
	  $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; status=$$?; \
	  grep -E 'No error found|error\(s\) found|failed|violated|states, ' $(MODEL_BUILD)/$$name.log; \
	  if [ $$status -ne 0 ]; then echo "model: $$name failed, see $(MODEL_BUILD)/$$name.log"; exit 1; fi; \
	done
	@echo "model: clean"

model-counterexamples: $(addprefix $(MODEL_BUILD)/,$(MODEL_VARIANTS))
	@for name in $(MODEL_VARIANTS); do \
	  echo "model: $$name (must fail)"; \
	  if $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; then \
	    echo "model: $$name found no counterexample"; exit 1; fi; \
	  grep -m1 -E 'failed|violated' $(MODEL_BUILD)/$$name.log; \
	done
	@echo "model: every counterexample reproduced"

$(MODEL_BUILD)/%.c: $(MODEL_SRC)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(MODEL_RUMUR_FLAGS) $< --output $@

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Variants are generated from the checked models
$(MODEL_BUILD)/bsp_tags_late.m: $(MODEL_SRC)/bsp_tags.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  Lateness: 1;/  Lateness: 2;/' $< > $@

$(MODEL_BUILD)/bsp_inval_no_mark.m: $(MODEL_SRC)/bsp_inval.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  MarkSameCycle: true;/  MarkSameCycle: false;/' $< > $@

$(MODEL_BUILD)/bsp_inval_no_retry.m: $(MODEL_SRC)/bsp_inval.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  RetryOnFlip: true;/  RetryOnFlip: false;/' $< > $@

$(MODEL_BUILD)/bsp_inval_late_epoch.m: $(MODEL_SRC)/bsp_inval.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  SameCycleEpoch: true;/  SameCycleEpoch: false;/' $< > $@

$(MODEL_BUILD)/bsp_inval_lost_merge.m: $(MODEL_SRC)/bsp_inval.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  MergeOnCompletion: true;/  MergeOnCompletion: false;/' $< > $@

$(addprefix $(MODEL_BUILD)/,$(addsuffix .c,$(MODEL_VARIANTS))): $(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) $(MODEL_RUMUR_FLAGS) $< --output $@
