`verilator_config

// Outputs of shared FIFOs and RAMs that a unit does not need are left open by name
lint_off -rule PINCONNECTEMPTY

// Assertions sample rst_ni in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Package constants are shared by all units and the reduced-size build; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/bsp_pkg.sv"

// Macro tiles have ports as wide as the widest macro; each kind uses a part
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/bsp_macro_*.sv"
