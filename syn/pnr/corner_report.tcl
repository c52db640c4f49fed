# Slack per corner, area, cells and routed nets for the results table

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
      -sort_by_slack]
    if { [llength $worst] == 0 } {
      error "no $check path at corner $corner"
    }
    set worst_slack [get_property [lindex $worst 0] slack]
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    set tns 0.0
    foreach path $failing {
      set tns [expr { $tns + [get_property $path slack] }]
    }
    puts $report [format "slack %s %s worst %.1f tns %.1f failing %d" \
      $corner $check $worst_slack $tns [llength $failing]]
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -sort_by_slack \
      -format full_clock_expanded -fields {slew cap fanout} \
      > $::env(REPORTS_DIR)/6_${corner}_${check}.rpt
  }
}

# Reset to outputs through the clear pins, which the SoC's synchronous assertion makes real paths
set reset_ports [get_ports rst_n]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -from $reset_ports -to [all_outputs] -path_delay $delay \
      -corner $corner -group_path_count 10000 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      error "no timed path from rst_n to an output at corner $corner"
    }
    puts $report [format "reset %s %s worst %.1f outputs %d" $corner $check \
      [get_property [lindex $paths 0] slack] [llength $paths]]
  }
}
report_checks -from $reset_ports -to [all_outputs] -path_delay max -corner [lindex $::env(CORNERS) 0] \
  -group_path_count 5 -sort_by_slack -format full_clock_expanded -fields {slew cap fanout} \
  > $::env(REPORTS_DIR)/6_reset_outputs.rpt

# Nets that connect two or more pins, and how many of them have wires
set block [ord::get_db_block]
set connected 0
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr connected
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "nets $connected routed $routed"

set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP_PRE ENDCAP_POST ENDCAP} } {
    continue
  }
  incr cells
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set dbu [$block getDbUnitsPerMicron]
puts $report [format "cells %d area %.1f" $cells [expr { $area / $dbu / $dbu }]]

close $report
