# Completion unit testbench

BSP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
export BSP_ROOT
CPL_BUILD ?= $(BSP_ROOT)/build/cpl
CPL_VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps --build-jobs 2 -O1 --top-module tb_cpl -f $(BSP_ROOT)/dv/unit/cpl/cpl.f

.PHONY: build run build_small run_small

build:
	@mkdir -p $(CPL_BUILD)/full
	@echo "unit cpl: building tb_cpl, full size"
	@$(CPL_VERILATOR) -Mdir $(CPL_BUILD)/full > $(CPL_BUILD)/full/build.log 2>&1 \
	  || (tail -n 40 $(CPL_BUILD)/full/build.log; exit 1)

run: build
	@echo "unit cpl: running tb_cpl, full size"
	@$(CPL_BUILD)/full/Vtb_cpl

build_small:
	@mkdir -p $(CPL_BUILD)/small
	@echo "unit cpl: building tb_cpl, reduced size"
	@$(CPL_VERILATOR) -DBSP_SMALL -Mdir $(CPL_BUILD)/small > $(CPL_BUILD)/small/build.log 2>&1 \
	  || (tail -n 40 $(CPL_BUILD)/small/build.log; exit 1)

run_small: build_small
	@echo "unit cpl: running tb_cpl, reduced size"
	@$(CPL_BUILD)/small/Vtb_cpl
