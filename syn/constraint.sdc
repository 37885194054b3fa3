# 384 MHz, in picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]

# neighbor budgets, a quarter of the cycle on each side
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.25}] -clock core_clock [all_outputs]

# The neighbors hang on the same clock tree, so their earliest launch is their
# own insertion delay plus a clock-to-output, taken as a tenth of the cycle.
# Against the ideal clock alone, every input needs hold buffers that only
# make up for the insertion delay of this block.
set_input_delay -min [expr {$clk_period * 0.10}] -clock core_clock $data_inputs
set_output_delay -min [expr {$clk_period * 0.02}] -clock core_clock [all_outputs]

# The synchronous reset is timed like any input once the flow has buffered
# it. Timing of the netlist before placement leaves it out (syn/sta.tcl).
set_input_delay -max [expr {$clk_period * 0.25}] -clock core_clock [get_ports i_rst_n]
set_input_delay -min [expr {$clk_period * 0.10}] -clock core_clock [get_ports i_rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
