# Slack at each corner and unrouted nets of the final layout, for scripts/check_layout.py

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set handle [open $report_file w]

# timing per corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $handle [format "slack %s %s worst %.2f total %.2f" $corner $check \
      [sta::time_sta_ui $worst] [sta::time_sta_ui $total]]
  }
}

# A net with two or more pins and no wire was left unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts $handle "unrouted_net [$net getName]"
  }
}
puts $handle "nets $signal_nets unrouted $unrouted"

# size
set block [ord::get_db_block]
set area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $handle [format "cells %d area %.1f" $cells [expr {$area / $dbu / $dbu}]]
close $handle
