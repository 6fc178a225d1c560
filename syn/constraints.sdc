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

# The registers outside hang on the same clock tree as ours. Every port delay is therefore taken
# from the clock at one of our own flops (-reference_pin), and it carries that flop's propagated
# latency at each corner. Against the ideal edge at the clk port, a hold check at an input loses
# the whole depth of the tree (190 to 275 ps at BC). A virtual clock with a fixed latency was not
# used, because the depth differs by corner and by module. The reference is the first flop by name,
# never a RAM macro, and the skew between it and the other sinks is left to the hold repair.
set flop_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    lappend flop_clocks [get_full_name $pin]
  }
}
set reference {}
if {[llength $flop_clocks] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $flop_clocks] 0]]]
}

set_input_delay -max $outside -clock clk {*}$reference $inputs
set_input_delay -min 20 -clock clk {*}$reference $inputs
set_output_delay -max $outside -clock clk {*}$reference [all_outputs]
set_output_delay -min -35 -clock clk {*}$reference [all_outputs]

# The input of the reset synchronizer is asynchronous to clk, so its release is not timed
# there. Inside the block, rst_n comes from the synchronizer's last register and is timed as
# a data input above.
set async_reset [get_ports -quiet rst_in_n]
if {[llength $async_reset] > 0} {
  set_false_path -from $async_reset
}
