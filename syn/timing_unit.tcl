foreach lib [split $::env(LIBS) " "] {
  read_liberty $lib
}
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef

set out $::env(OUT)
set unit $::env(UNIT)
set period 2604

proc verilog_name {name} {
  if {[regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name]} {
    return $name
  }
  return "\\$name "
}

# WRAPPER
# One instance of every unique module sits side by side in a wrapper, so one timing run covers
# the unit. Instances share only the clock and the reset.
set modules {}
set file [open $out/ports.txt r]
while {[gets $file line] >= 0} {
  if {[regexp {^module (\S+)$} $line -> name]} {
    lappend modules $name
    set ports($name) {}
  } elseif {[regexp {^(input|output|inout) \[(\d+):(\d+)\] (\S+)$} $line -> dir msb lsb port]} {
    lappend ports([lindex $modules end]) [list $dir $msb $lsb $port]
  }
}
close $file

set rams {}
set file [open $out/rams.txt r]
while {[gets $file line] >= 0} {
  lappend rams [string trim $line]
}
close $file

foreach kind {unit_input unit_output cut_input cut_output ram_input ram_output} {
  set budget_ports($kind) {}
}
set header [list clk rst_n]
set declarations {}
set instances {}
set index 0
foreach name $modules {
  set connections {}
  set number 0
  foreach entry $ports($name) {
    lassign $entry dir msb lsb port
    if {$port eq "clk" || $port eq "rst_n"} {
      lappend connections ".$port\($port\)"
      continue
    }
    if {[regexp {\.(clk|rst_n)$} $port]} {
      continue
    }
    set net m${index}_${number}_[regsub -all {[^A-Za-z0-9_]} $port _]
    incr number
    lappend header $net
    lappend declarations "  $dir \[$msb:$lsb\] $net;"
    lappend connections ".[verilog_name $port]\($net\)"
    set kind cut
    if {[regexp {^(.*)\.[^.]+$} $port -> instance] && "$name/$instance" in $rams} {
      set kind ram
    } elseif {$name eq $unit && [string first . $port] < 0} {
      set kind unit
    }
    lappend budget_ports(${kind}_$dir) $net
  }
  set instance_name($index) $name
  lappend instances "  [verilog_name $name] u$index ([join $connections {, }]);"
  incr index
}

set wrapper [open $out/wrapper.v w]
puts $wrapper "module kd_timing_wrapper ([join $header {, }]);"
puts $wrapper "  input clk;"
puts $wrapper "  input rst_n;"
puts $wrapper [join $declarations "\n"]
puts $wrapper [join $instances "\n"]
puts $wrapper "endmodule"
close $wrapper

read_verilog $out/timing.v
read_verilog $out/wrapper.v
link_design kd_timing_wrapper

# CONSTRAINTS
# The unit's own ports take the layout budget of 30 % of the period outside. A cut between two
# modules of the unit gives each side half the period, so a path that crosses one cut is within
# the period whenever both sides meet their own budget. The RAM macros of the PDK read out in
# 218 ps and need 50 ps of setup, so their pins get 10 %.
create_clock -name clk -period $period [get_ports clk]
foreach {kind fraction} {unit 0.3 cut 0.5 ram 0.1} {
  set delay [expr {$period * $fraction}]
  if {[llength $budget_ports(${kind}_input)]} {
    set_input_delay -max $delay -clock clk [get_ports $budget_ports(${kind}_input)]
    set_input_delay -min 20 -clock clk [get_ports $budget_ports(${kind}_input)]
  }
  if {[llength $budget_ports(${kind}_output)]} {
    set_output_delay -max $delay -clock clk [get_ports $budget_ports(${kind}_output)]
    set_output_delay -min 20 -clock clk [get_ports $budget_ports(${kind}_output)]
  }
}

# The reset is released through the synchronizer inside the block and is not timed before
# placement, because it is unbuffered until then.
set_false_path -from [get_ports rst_n]

# Gain buffering stands in for the placement-time repair of high-fanout nets. Without it a
# broadcast control flop drives thousands of pins and its delay swamps every path.
repair_design -buffer_gain 4.0

# WORST PATH PER MODULE
proc owner {object} {
  set name [get_full_name $object]
  if {[regexp {^u(\d+)/} $name -> index]} {
    return $index
  }
  if {[regexp {^m(\d+)_} $name -> index]} {
    return $index
  }
  return -1
}

proc readable {object} {
  set name [get_full_name $object]
  if {[regexp {^u(\d+)/(.*)$} $name -> index rest]} {
    return "$::instance_name($index)/$rest"
  }
  return $name
}

proc levels {path_end} {
  set count 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr count
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr count -1
  }
  return $count
}

# A path from a cut input to a cut output through nothing but buffers is wiring between two
# children. At half the period on each side it can never pass, so it is listed on its own.
proc feedthrough {path_end} {
  if {![get_property [get_property $path_end startpoint] is_port]
      || ![get_property [get_property $path_end endpoint] is_port]} {
    return 0
  }
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"
        && ![regexp {^(BUF|INV|HB)} [get_property [get_cells -of_objects $pin] ref_name]]} {
      return 0
    }
  }
  return 1
}

set path_ends [find_timing_paths -path_delay max -group_path_count 100000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
foreach path_end $path_ends {
  set index [owner [get_property $path_end endpoint]]
  if {$index < 0} {
    continue
  }
  set kind [expr {[feedthrough $path_end] ? "feedthrough" : "logic"}]
  if {![info exists worst($kind,$index)]} {
    set worst($kind,$index) $path_end
  }
}

set results [open $out/timing.txt w]
for {set index 0} {$index < [llength $modules]} {incr index} {
  set name $instance_name($index)
  foreach kind {logic feedthrough} {
    if {![info exists worst($kind,$index)]} {
      puts $results "$kind $name untimed"
      continue
    }
    set path_end $worst($kind,$index)
    set slack [expr {round([get_property $path_end slack])}]
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    puts $results [format "%s %s %d %s %s %d" $kind $name $slack [readable $start] \
      [readable $end] [levels $path_end]]
    if {$slack < 0 && $kind eq "logic"} {
      if {[get_property $end is_port]} {
        report_checks -path_delay max -digits 0 -format full -to [get_ports [get_full_name $end]]
      } else {
        report_checks -path_delay max -digits 0 -format full -to [get_pins [get_full_name $end]]
      }
    }
  }
}
close $results
report_checks -path_delay max -digits 0 -format full
