foreach lib [split $::env(LIBS) " "] {
  read_liberty $lib
}
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7_tech_1x_201209.lef
read_lef $::env(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef

set out $::env(OUT)
set unit $::env(UNIT)
set batch $::env(BATCH)
set period 2604

proc verilog_name {name} {
  if {[regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name]} {
    return $name
  }
  return "\\$name "
}

# WRAPPER
# One instance of every module of the batch sits side by side in a wrapper. Instances share only
# the clock and the reset, so a module times the same in any batch. Instances and port nets are
# numbered by the place of the module in the unit, whatever the batch.
set modules $::env(MODULES)
set count 0
set file [open $out/ports.txt r]
while {[gets $file line] >= 0} {
  if {[regexp {^module (\S+)$} $line -> name]} {
    set current $name
    set position($name) $count
    incr count
    set ports($name) {}
  } elseif {[regexp {^(input|output|inout) \[(\d+):(\d+)\] (\S+)$} $line -> dir msb lsb port]} {
    lappend ports($current) [list $dir $msb $lsb $port]
  }
}
close $file

set file [open $out/modules.txt r]
while {[gets $file line] >= 0} {
  lassign $line name count
  set cells($name) $count
}
close $file

set rams {}
set file [open $out/rams.txt r]
while {[gets $file line] >= 0} {
  lappend rams [string trim $line]
}
close $file

# Every port bit of a module gets a flop in the wrapper, clocked by a copy of clk shifted by the
# budget of that port. Input and output delays on tens of thousands of ports make the timer
# crawl, and the shifted clocks give the same checks.
set budgets {unit 0.3 cut 0.5 ram 0.1}
set header [list clk rst_n]
foreach {kind fraction} $budgets {
  lappend header launch_$kind capture_$kind
}
set declarations {}
set instances {}
set expected 0
foreach name $modules {
  if {![info exists ports($name)] || ![info exists cells($name)]} {
    error "module $name has no ports or no netlist"
  }
  set index $position($name)
  incr expected $cells($name)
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
    set kind cut
    if {[regexp {^(.*)\.[^.]+$} $port -> instance] && "$name/$instance" in $rams} {
      set kind ram
    } elseif {$name eq $unit && [string first . $port] < 0} {
      set kind unit
    }
    lappend declarations "  wire \[$msb:$lsb\] $net;"
    lappend connections ".[verilog_name $port]\($net\)"
    set low [expr {min($msb, $lsb)}]
    set high [expr {max($msb, $lsb)}]
    for {set bit $low} {$bit <= $high} {incr bit} {
      incr expected
      if {$dir eq "input"} {
        lappend declarations "  DFFHQNx1_ASAP7_75t_R ${net}_launch_$bit (.CLK(launch_$kind),\
 .D(), .QN($net\[$bit\]));"
      } else {
        lappend declarations "  DFFHQNx1_ASAP7_75t_R ${net}_capture_$bit (.CLK(capture_$kind),\
 .D($net\[$bit\]), .QN());"
      }
    }
  }
  set instance_name($index) $name
  lappend instances "  [verilog_name $name] u$index ([join $connections {, }]);"
}

set wrapper [open $out/wrapper_$batch.v w]
puts $wrapper "module kd_timing_wrapper ([join $header {, }]);"
foreach port $header {
  puts $wrapper "  input $port;"
}
puts $wrapper [join $declarations "\n"]
puts $wrapper [join $instances "\n"]
puts $wrapper "endmodule"
close $wrapper

# The modules are read one file each and the link flattens them. A module left unlinked would
# drop out of the count of cells.
foreach name $modules {
  read_verilog $out/modules/$name.v
}
read_verilog $out/wrapper_$batch.v
link_design kd_timing_wrapper
set linked [llength [[ord::get_db_block] getInsts]]
if {$linked != $expected} {
  error "batch $batch linked $linked cells where its netlists and port flops hold $expected"
}

# CONSTRAINTS
# The unit's own ports take the layout budget of 30 % of the period outside. A cut between two
# modules of the unit gives each side half the period, so a path that crosses one cut is within
# the period whenever both sides meet their own budget. The RAM macros of the PDK read out in
# 218 ps and need 50 ps of setup, so their pins get 10 %. A path from a port straight to a port
# gets what the two budgets leave.
create_clock -name clk -period $period [get_ports clk]
foreach {kind fraction} $budgets {
  set launch [expr {round($period * $fraction)}]
  set capture [expr {$period - $launch}]
  create_clock -name launch_$kind -period $period -waveform [list $launch [expr {$launch + 1}]] \
    [get_ports launch_$kind]
  create_clock -name capture_$kind -period $period \
    -waveform [list $capture [expr {$capture + 1}]] [get_ports capture_$kind]
}
foreach {from from_fraction} $budgets {
  foreach {to to_fraction} $budgets {
    set_max_delay [expr {round($period * (1.0 - $from_fraction - $to_fraction))}] \
      -from [get_clocks launch_$from] -to [get_clocks capture_$to]
  }
}

# The reset is released through the synchronizer inside the block and is not timed before
# placement, because it is unbuffered until then.
set_false_path -from [get_ports rst_n]

# Gain buffering stands in for the placement-time repair of high-fanout nets. Without it a
# broadcast control flop drives thousands of pins and its delay swamps every path.
repair_design -buffer_gain 4.0

# WORST PATH PER MODULE
# Paths are read back from the timer's own report, one module at a time.
proc module_paths {args} {
  sta::redirect_string_begin
  report_checks -path_delay max {*}$args -group_path_count 1 -digits 0 -format full
  set text [sta::redirect_string_end]
  set paths {}
  foreach report [lrange [split [string map [list "Startpoint: " "\x01"] $text] "\x01"] 1 end] {
    regexp {^(\S+)} $report -> start
    regexp {Endpoint: (\S+)} $report -> end
    if {![regexp {\n\s*(-?\d+)\s+slack} $report -> slack]} {
      continue
    }
    set cells {}
    foreach {line ref} [regexp -all -inline -line {^\s+-?\d+\s+-?\d+ [v^] \S+/(?:Y|QN|Q|CON|SN) \((\S+)\)$} \
        $report] {
      lappend cells $ref
    }
    set cells [lrange $cells 1 end]
    lappend paths [list $slack $start $end [llength $cells] $report]
  }
  return $paths
}

proc readable {name} {
  if {[regexp {^u(\d+)/(.*)$} $name -> index rest]} {
    return "$::instance_name($index)/$rest"
  }
  return $name
}

proc owner {name} {
  if {[regexp {^u(\d+)/} $name -> index]} {
    return $index
  }
  if {[regexp {^m(\d+)_} $name -> index]} {
    return $index
  }
  return -1
}

# Endpoints are sorted by module first, so every report is small. A path from an input straight
# to an output of a module is reported on its own. It is held to what the budgets on its two
# ends leave, which is nothing between two cuts, so it is listed and not taken as the module's
# slack.
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {[regexp {_capture_\d+/D$} $name]} {
    lappend capture_pins([owner $name]) $pin
  } elseif {![regexp {_launch_\d+/D$} $name]} {
    lappend data_pins([owner $name]) $pin
  }
}
set launch_clocks [get_clocks launch_*]

set results [open $out/timing_$batch.txt w]
foreach name $modules {
  set index $position($name)
  set paths(logic) {}
  set paths(through) {}
  if {[info exists data_pins($index)]} {
    lappend paths(logic) {*}[module_paths -to $data_pins($index)]
  }
  if {[info exists capture_pins($index)]} {
    lappend paths(logic) {*}[module_paths -from [get_clocks clk] -to $capture_pins($index)]
    lappend paths(through) {*}[module_paths -from $launch_clocks -to $capture_pins($index)]
  }
  foreach kind {logic through} {
    set worst {}
    foreach path $paths($kind) {
      if {$worst eq {} || [lindex $path 0] < [lindex $worst 0]} {
        set worst $path
      }
    }
    if {$worst eq {}} {
      puts $results "$kind $name untimed"
      continue
    }
    lassign $worst slack start end levels report
    puts $results [format "%s %s %d %s %s %d" $kind $name $slack [readable $start] \
      [readable $end] $levels]
    if {$slack < 0} {
      puts "Worst $kind path of $name\nStartpoint: $report"
    }
  }
}
close $results
