`verilator_config

// Allow the second driver of the flop RAM arrays, filled with random words at time 0
lint_off -rule MULTIDRIVEN -file "*rtl/common/bsp_ram_1*.sv" -match "*mem_q*"
