# Bowsprit endpoint timing constraints, 480 MHz

set clk_period 2083
set clk_port [get_ports clk_i]
create_clock -name core_clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets, with separate minimum and maximum delays
set data_inputs [delete_from_list [all_inputs] [list $clk_port [get_ports rst_ni]]]
set_input_delay -clock core_clk -max 600 $data_inputs
set_input_delay -clock core_clk -min 50 $data_inputs
set_output_delay -clock core_clk -max 600 [all_outputs]
set_output_delay -clock core_clk -min 50 [all_outputs]

# Reset asynchronously and release through the two-flop synchronizer u_rst_sync. At the top,
# rst_ni reaches only the synchronizer's clear pins, whose release may be metastable by design,
# so it has no recovery or removal check, and the synchronized reset is timed to every flop it
# clears. A unit synthesized alone has no synchronizer, and its rst_ni stands for the
# synchronized reset, so there it is timed from its input delays.
set_input_delay -clock core_clk -max 600 [get_ports rst_ni]
set_input_delay -clock core_clk -min 50 [get_ports rst_ni]
if {[llength [get_cells -quiet u_rst_sync]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
