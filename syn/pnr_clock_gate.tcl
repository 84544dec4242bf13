source $::env(SCRIPTS_DIR)/load.tcl
# an earlier stage, such as 4_cts, is timed with parasitics estimated from the placement
if {[info exists ::env(GATE_STAGE)]} {
  load_design $::env(GATE_STAGE).odb $::env(GATE_STAGE).sdc
  estimate_parasitics -placement
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_clock_gate.rpt w]

# register clock pins below a net, through the buffers that clock-tree synthesis inserted
proc clock_sinks {net} {
  set sinks {}
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] ne "INPUT"} {
      continue
    }
    set inst [$iterm getInst]
    if {[regexp {^(BUF|CLKBUF|HB|INV)} [[$inst getMaster] getName]]} {
      foreach out [$inst getITerms] {
        if {[$out getIoType] eq "OUTPUT" && [$out getNet] ne "NULL"} {
          lappend sinks {*}[clock_sinks [$out getNet]]
        }
      }
    } else {
      # the database escapes the brackets that the timer prints bare
      lappend sinks [string map {\\ ""} "[$inst getName]/[[$iterm getMTerm] getName]"]
    }
  }
  return $sinks
}

set gates [get_cells -quiet -filter "ref_name =~ ICG*" *]
if {[llength $gates] != 1} {
  error "pnr_clock_gate: [llength $gates] clock gates, one expected"
}
set gate_name [get_full_name $gates]
set block [ord::get_db_block]
set gate_out [[$block findInst $gate_name] findITerm GCLK]
set gated [clock_sinks [$gate_out getNet]]
set is_gated [dict create]
foreach pin $gated {
  dict set is_gated $pin 1
}
set ungated {}
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {![dict exists $is_gated $name] && ![string match "$gate_name/*" $name]} {
    lappend ungated $name
  }
}
puts $report "gate $gate_name"
puts $report "gated_sinks [llength $gated]"
puts $report "ungated_sinks [llength $ungated]"
if {[llength $gated] == 0 || [llength $ungated] == 0} {
  error "pnr_clock_gate: no gated or no ungated register"
}

proc data_pins {clock_pins} {
  set pins {}
  foreach pin $clock_pins {
    set inst [string range $pin 0 [expr {[string last / $pin] - 1}]]
    lappend pins {*}[get_pins -quiet $inst/D]
  }
  return $pins
}

# capture clock latency over the registers, the earliest from setup paths, which capture on
# the early clock, and the latest from hold paths
proc insertion {pins scene} {
  set span {}
  foreach delay {max min} {
    set value {}
    set where {}
    foreach path_end [find_timing_paths -path_delay $delay -scenes $scene -to $pins \
                        -endpoint_path_count 1 -group_path_count 1000000] {
      set latency [$path_end target_clk_delay]
      if {$value eq "" || ($delay eq "max" && $latency < $value)
          || ($delay eq "min" && $latency > $value)} {
        set value $latency
        set where [get_full_name [[$path_end vertex] pin]]
      }
    }
    if {$value eq ""} {
      error "pnr_clock_gate: no timed register in $scene"
    }
    lappend span [sta::format_time $value 1] $where
  }
  return $span
}

set gated_data [data_pins $gated]
set ungated_data [data_pins $ungated]
set enable [get_pins $gate_name/ENA]

foreach scene $::env(CORNERS) {
  puts $report "$scene gated_insertion [insertion $gated_data $scene]"
  puts $report "$scene ungated_insertion [insertion $ungated_data $scene]"
  puts $report "$scene gate_clock [insertion $enable $scene]"
  foreach {check delay} {setup max hold min} {
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
                            -to $gated_data] 0]
    set slack [sta::format_time [$path_end slack] 1]
    set endpoint [get_full_name [[$path_end vertex] pin]]
    puts $report "$scene gated_$check $slack $endpoint"
    set path_end [lindex [find_timing_paths -path_delay $delay -scenes $scene -to $enable] 0]
    puts $report "$scene enable_$check [sta::format_time [$path_end slack] 1]"
  }
}

close $report
