# =============================================================================
# nr_signoff.tcl
# Routed layout checks at both corners
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/nr_signoff.rpt w]
set failed 0

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------

# The search returns the worst path of each group, so setup includes
# recovery and hold includes removal of the reset pins.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report [format "%-3s %-5s %10s" $corner $check "no path"]
      set failed 1
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts $report [format "%-3s %-5s %10.1f ps" $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins must carry detailed routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "%-9s %10d" unrouted $unrouted]
if {$unrouted > 0} {
  set failed 1
}

# The router prints the violation count after every iteration, so the last
# count in its log is the final one.
set route_log $::env(LOG_DIR)/5_2_route.log
set violations ""
if {[file exists $route_log]} {
  set handle [open $route_log r]
  foreach {match count} [regexp -all -inline {Number of violations = (\d+)} [read $handle]] {
    set violations $count
  }
  close $handle
}
if {$violations eq ""} {
  puts $report "router violation count not found"
  set failed 1
} else {
  puts $report [format "%-9s %10d" drc $violations]
  if {$violations > 0} {
    set failed 1
  }
}

puts $report [expr {$failed ? "FAIL" : "PASS"}]
close $report
exit $failed
