current_design gw_top

# 384 MHz, in picoseconds
set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]

# inputs arrive after the neighbors' clock-to-output and wires
set_input_delay -max [expr $clk_period * 0.25] -clock core_clock $data_inputs
set_input_delay -min [expr $clk_period * 0.02] -clock core_clock $data_inputs

# outputs must leave time for the neighbors' input logic
set_output_delay -max [expr $clk_period * 0.25] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.02] -clock core_clock [all_outputs]

# the synchronous reset has a full cycle and is buffered by the flow after placement
set_input_delay -max [expr $clk_period * 0.25] -clock core_clock [get_ports i_rst_n]
set_input_delay -min [expr $clk_period * 0.02] -clock core_clock [get_ports i_rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
