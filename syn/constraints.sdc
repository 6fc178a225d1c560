# One clock, 384 MHz (2604 ps), ASAP7 units are picoseconds
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every unit and slice boundary is registered. The logic outside gets 30 % of the period at a
# unit port and 50 % at a cut between two modules (PORT_OUTSIDE_PERCENT from the config). The
# minimum delays stand for a register with no logic outside: 20 ps of clock to output on an
# input, and 35 ps of hold at an output, which covers the register's hold at the fast corner.
set outside [expr {$clk_period * $::env(PORT_OUTSIDE_PERCENT) / 100.0}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $outside -clock clk $inputs
set_input_delay -min 20 -clock clk $inputs
set_output_delay -max $outside -clock clk [all_outputs]
set_output_delay -min -35 -clock clk [all_outputs]

# The input of the reset synchronizer is asynchronous to clk, so its release is not timed
# there. Inside the block, rst_n comes from the synchronizer's last register and is timed as
# a data input above.
set async_reset [get_ports -quiet rst_in_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
