source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# routed signal nets
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# worst slack per corner
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack] 0]
    if {$path_end eq ""} {
      puts $report "$scene $check none"
      continue
    }
    set slack [sta::format_time [$path_end slack] 1]
    set endpoint [get_full_name [[$path_end vertex] pin]]
    puts $report "$scene $check $slack $endpoint"
  }
}

close $report
