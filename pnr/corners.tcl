# Sign-off figures of the routed unit, one line each, for the results table

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Setup and hold at each corner, on the extracted wires
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    set worst ""
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      set worst none
    }
    puts $report "$check $corner $worst"
  }
}

# Wiring opens and the router's own rule check
puts $report "opens [check_wiring]"
puts $report "antennas [check_antennas]"
close $report

# Endpoints that miss hold, one line each, for reading which paths miss
set report [open $::env(REPORTS_DIR)/6_hold_misses.rpt w]
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay min -corner $corner -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    set endpoint [get_full_name [get_property $path endpoint]]
    puts $report "$corner $endpoint [get_property $path slack]"
  }
}
close $report
