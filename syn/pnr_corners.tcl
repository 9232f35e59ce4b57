# report_tns and report_wns give the worst of all corners, so each corner is read here on its own
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

proc slack_figures {scene delay} {
  set failing [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set total 0.0
  foreach path $failing {
    set total [expr {$total + [get_property $path slack]}]
  }
  set worst_paths [find_timing_paths -scenes $scene -path_delay $delay -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  if {![llength $worst_paths]} {
    error "no timed $delay path at $scene"
  }
  set worst [get_property [lindex $worst_paths 0] slack]
  foreach path $worst_paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format "wns %.1f tns %.1f failing %d" $worst $total [llength $failing]]
}

foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [slack_figures $corner max] hold [slack_figures $corner min]"
}

# a signal net with more than one pin and no wire is unrouted
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# logic cells, without the fill, tap and decap cells
set cells 0
set area 0.0
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]] ||
    [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "cells %d area %.1f" $cells $area]
close $report
