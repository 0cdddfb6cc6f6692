# =============================================================================
# nr_sta.tcl
# Slow-corner timing of one synthesized netlist
# =============================================================================

set top     $::env(NR_STA_TOP)
set out_dir $::env(NR_STA_OUT)
set prefix  $out_dir/$top

foreach lib $::env(NR_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NR_STA_NETLIST)
link_design $top
read_sdc syn/constraint.sdc

# The reset port has no driving cell, so before placement its net is ideal
# and recovery and removal check the port budget against the flops.
set sta_recovery_removal_checks_enabled 1

# -----------------------------------------------------------------------------
# Whole top
# -----------------------------------------------------------------------------

# Path objects do not survive the next path search, so each figure is read
# from its own search at once. Setup and hold are the core_clock group,
# recovery and removal the asynchronous group.
proc worst_slack {delay group} {
  set paths [find_timing_paths -path_delay $delay -path_group $group -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc failing_count {delay group} {
  return [llength [find_timing_paths -path_delay $delay -path_group $group -slack_max 0 \
    -group_path_count 100000 -endpoint_path_count 1]]
}

set failing [find_timing_paths -path_delay max -path_group core_clock -slack_max 0 \
  -group_path_count 100000 -endpoint_path_count 1]
set total_negative 0.0
foreach path $failing {
  set total_negative [expr {$total_negative + [get_property $path slack]}]
}

set summary [open $prefix.timing.rpt w]
puts $summary "clock period (ps)            [format %.0f [get_property [get_clocks core_clock] period]]"
puts $summary "worst setup slack (ps)       [worst_slack max core_clock]"
puts $summary "total negative slack         [format %.1f $total_negative]"
puts $summary "failing endpoints            [llength $failing]"
puts $summary "worst hold slack (ps)        [worst_slack min core_clock]"
puts $summary "failing hold endpoints       [failing_count min core_clock]"
puts $summary "worst recovery slack (ps)    [worst_slack max asynchronous]"
puts $summary "worst removal slack (ps)     [worst_slack min asynchronous]"
puts $summary "failing reset endpoints      [expr {[failing_count max asynchronous] + [failing_count min asynchronous]}]"
close $summary

report_checks -path_delay max -path_group core_clock -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $prefix.paths.rpt
report_checks -path_delay min -path_group core_clock -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $prefix.hold.rpt
report_checks -path_delay min_max -path_group asynchronous -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $prefix.reset.rpt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1 > $prefix.failing.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $prefix.drv.rpt

# -----------------------------------------------------------------------------
# Worst path per unit inside nr_top
# -----------------------------------------------------------------------------

set summary [open $prefix.timing.rpt a]
foreach unit $::env(NR_STA_UNITS) {
  set instance u_[string range $unit 3 end]
  set cells [get_cells -quiet $instance/*]
  if {[llength $cells] == 0} {
    continue
  }
  set paths [find_timing_paths -path_delay max -to $cells -group_path_count 1]
  if {[llength $paths] == 0} {
    continue
  }
  puts $summary [format "%-9s worst slack (ps) %9.1f" $unit \
    [get_property [lindex $paths 0] slack]]
  report_checks -path_delay max -to $cells -group_path_count 5 -endpoint_path_count 1 \
    -digits 1 > $prefix.$unit.paths.rpt
}
close $summary
