# Worst setup and hold slack at each corner, and the signal nets left without a wire
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack] 0]
    if {$path_end ne ""} {
      puts $report "$corner $check [sta::format_time [$path_end slack] 1]"
    }
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {SIGNAL CLOCK} && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
