# Layout summary

set summary_path $::env(REPORTS_DIR)/6_layout_summary.rpt
set block [ord::get_db_block]
puts "layout summary: writing $summary_path"

# Count the logic cells and their area
# Fillers, taps and decaps are physical only, so they are left out.
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match "*TAPCELL*" [$master getName]] \
      || [string match "DECAP*" [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Find signal nets that need a wire and have none
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Check the routed layout against the design rules
set drc_path $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $drc_path
set drc 0
set category [$block findMarkerCategory DRC]
if {$category ne "NULL" && $category ne ""} {
  set drc [$category getMarkerCount]
}

# Write the summary
set channel [open $summary_path w]
puts $channel "design $::env(DESIGN_NAME)"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area %.1f" $area]
puts $channel "nets $nets"
puts $channel "unrouted_nets $unrouted"
puts $channel "drc_violations $drc"
foreach corner $::env(CORNERS) {
  puts $channel [format "setup %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold %s %.1f" $corner [worst_slack -min -corner $corner]]
}
close $channel
puts "layout summary: $cells cells, $macros macros, $unrouted of $nets nets unrouted, $drc DRC"
