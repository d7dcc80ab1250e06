# Scheduler unit testbench

SCHED_DIR := build/sched/unit
SCHED_BIN := $(SCHED_DIR)/obj/Vtb_sched
SCHED_TB := dv/unit/sched/sched_tb_pkg.sv dv/unit/sched/sched_xlat_bfm.sv \
  dv/unit/sched/sched_tag_bfm.sv dv/unit/sched/sched_wr_bfm.sv dv/unit/sched/tb_sched.sv
SCHED_RTL := rtl/pkg/bsp_pkg.sv rtl/common/bsp_ram_pkg.sv rtl/common/bsp_fifo.sv \
  rtl/common/bsp_macro_1p.sv rtl/common/bsp_macro_1r1w.sv rtl/common/bsp_ram_1r1w.sv \
  rtl/common/bsp_rr_arb.sv $(sort $(wildcard rtl/sched/*.sv))
SCHED_PKG := rtl/common/bsp_ram_pkg.sv rtl/sched/bsp_sched_pkg.sv
SCHED_FLAGS := --binary --timing --assert --build-jobs 2 -j 2 --timescale 1ns/1ps \
  --top-module tb_sched -Wno-fatal +incdir+rtl/include

.PHONY: run build

$(SCHED_BIN): $(SCHED_TB) $(SCHED_RTL)
	@echo "Building the scheduler testbench in $(SCHED_DIR)"
	@mkdir -p $(SCHED_DIR)
	verilator $(SCHED_FLAGS) -Mdir $(SCHED_DIR)/obj rtl/pkg/bsp_pkg.sv $(SCHED_PKG) \
	  $(filter-out rtl/pkg/bsp_pkg.sv $(SCHED_PKG),$(SCHED_RTL)) $(SCHED_TB) \
	  > $(SCHED_DIR)/build.log 2>&1 || (tail -40 $(SCHED_DIR)/build.log; exit 1)

build: $(SCHED_BIN)

run: $(SCHED_BIN)
	@echo "Running the scheduler tests"
	$(SCHED_BIN) +SEED=$(or $(SEED),1) $(if $(TEST),+TEST=$(TEST))
