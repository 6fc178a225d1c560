# Setup slack of one synthesized module at the slow corner, before placement.
foreach lib [split $::env(LIBS) " "] {
  read_liberty $lib
}
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_verilog $::env(NETLIST)
link_design $::env(MODULE)

if {[llength [get_ports -quiet clk]] == 0} {
  puts "RESULT $::env(MODULE) unclocked"
  exit
}
source $::env(ROOT)/syn/constraints.sdc

# Gain buffering stands in for the placement-time repair of high-fanout nets. Without it a
# broadcast control flop drives thousands of pins and its delay swamps every path.
repair_design -buffer_gain 4.0

set slack [expr {[sta::worst_slack_cmd max] * 1e12}]
puts [format "RESULT %s %.0f" $::env(MODULE) $slack]
report_checks -path_delay max -digits 0 -format full
