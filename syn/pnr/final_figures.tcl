# Sign-off figures of the finished layout, one "name value" line each, into 6_figures.rpt: setup
# and hold slack per corner, antenna faults, unrouted nets, and cells and macros with their area.

set figures_path $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_path w]

# Slack per corner, in ns
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $corner $min_max]
    set total [sta::total_negative_slack_scene_cmd $corner $min_max]
    puts $figures [format "%s_worst_slack_%s %.4f" $check $name [expr {$worst * 1e9}]]
    puts $figures [format "%s_total_negative_slack_%s %.4f" $check $name [expr {$total * 1e9}]]
  }
}

puts $figures "antenna_violations [check_antennas]"

# Signal nets with more than one pin and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"

# Logic cells and macros; fill, taps and other physical-only cells are counted apart
set dbu [$block getDbUnitsPerMicron]
set counts [dict create cells 0 macros 0 physical_cells 0]
set areas [dict create cells 0.0 macros 0.0 physical_cells 0.0]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  switch -glob -- [$master getType] {
    BLOCK* { set kind macros }
    CORE { set kind cells }
    default { set kind physical_cells }
  }
  dict incr counts $kind
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  dict set areas $kind [expr {[dict get $areas $kind] + $cell_area}]
}
foreach kind {cells macros physical_cells} {
  puts $figures "${kind}_count [dict get $counts $kind]"
  puts $figures [format "%s_area_um2 %.1f" $kind [dict get $areas $kind]]
}

close $figures
puts "wrote $figures_path"
