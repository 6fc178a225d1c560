# One clock, 384 MHz (2604 ps), ASAP7 units are picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Every unit boundary is registered, so ports get 30 % of the period for the outside logic
set_input_delay -max [expr {$clk_period * 0.3}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# The reset is released through the synchronizer inside the block and is not timed before
# placement, because it is unbuffered until then.
set_false_path -from [get_ports rst_n]
