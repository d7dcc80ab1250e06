# Translation unit testbench

BSP_ROOT ?= $(abspath .)
export BSP_ROOT
OUT := $(BSP_ROOT)/build/xlat/unit
FILES := $(BSP_ROOT)/dv/unit/xlat/xlat.f
SEED ?= 1

.PHONY: build run

# RTL lint runs in the lint target, so the testbench build only reports errors
build:
	@echo "unit_xlat: building"
	@mkdir -p $(OUT)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --build-jobs 2 -Mdir $(OUT) --top-module tb_xlat \
	  -f $(FILES) -o tb_xlat > $(OUT)/build.log 2>&1 \
	  || (tail -n 40 $(OUT)/build.log; exit 1)

run: build
	@echo "unit_xlat: running seed $(SEED)"
	$(OUT)/tb_xlat +seed=$(SEED) +trace=$(OUT)/xlat_trace.log
