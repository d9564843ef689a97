# Sign-off figures of one routed unit, run after the final report of the flow.
# Every figure goes to REPORTS_DIR/signoff.txt as a name and a value. A figure
# that cannot be found is left out, and the Makefile then fails the unit.

set block [ord::get_db_block]
set figures [open $::env(REPORTS_DIR)/signoff.txt w]

# SIZE
# Fill and tap cells are left out of the count and the area.
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures [format "area %.1f" $area]

# TIMING PER CORNER
# The parasitics of the final extraction time both corners. Slacks are
# converted from seconds to the libraries' unit (ps).
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    puts $figures [format "%s_%s %.1f" $check $corner $slack]
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted $unrouted"

# A fresh check of the final layout against the router's rules
set drc_report $::env(REPORTS_DIR)/signoff_drc.rpt
drt::check_drc -output_file $drc_report
set channel [open $drc_report r]
set report [read $channel]
close $channel
set violations [regexp -all -line {^\s*violation type:} $report]

# A report with text but no violation line in the known form is not taken
# as clean.
if {$violations == 0 && [string trim $report] ne ""} {
  set violations unparsed
}
puts $figures "drc $violations"

close $figures

# Opens by metal, from the router's own check, which WIRING_CHECK_TCL names
if {[info exists ::env(WIRING_CHECK_TCL)]} {
  source $::env(WIRING_CHECK_TCL)
}
