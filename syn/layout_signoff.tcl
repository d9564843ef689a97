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
# The parasitics of the final extraction time both corners. Recovery and
# removal at the asynchronous set and clear pins form their own path group,
# which setup and hold leave out. The worst path of each group must agree
# with the corner's worst slack, or the figures of that corner are left out.
# Slacks are in the libraries' unit (ps).
set async_group asynchronous
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {check reset_check min_max} {setup recovery max hold removal min} {
    set worst {}
    set worst_reset {}
    foreach path [find_timing_paths -path_delay $min_max -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {[$path path_group_name] eq $async_group} {
        set worst_reset $slack
      } elseif {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
    }
    set found [concat $worst $worst_reset]
    set worst_all [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    if {[llength $found] == 0 || abs([tcl::mathfunc::min {*}$found] - $worst_all) > 0.05} {
      continue
    }
    foreach {name value} [list $check $worst $reset_check $worst_reset] {
      if {$value ne {}} {
        puts $figures [format "%s_%s %.1f" $name $corner $value]
      }
    }
  }
}

# RESET TREE
# Every asynchronous set or clear pin is a reset pin, which the tree from
# rst_n reaches, or is tied to a cell without inputs. A reset pin must have
# both a recovery and a removal check. The tree is walked through its cells
# for the most loads on one of its nets and the most cells before a pin.
set reset_pins {}
foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only] {
  dict set reset_pins [sta::sta_to_db_pin $pin] 1
}
set reset_count 0
set untimed 0
set other 0
foreach pin [all_registers -async_pins] {
  set iterm [sta::sta_to_db_pin $pin]
  if {[dict exists $reset_pins $iterm]} {
    incr reset_count
    if {[get_property $pin slack_max] eq "INF" || [get_property $pin slack_min] eq "INF"} {
      incr untimed
    }
    continue
  }
  set tied 0
  set net [$iterm getNet]
  if {$net ne "NULL"} {
    foreach driver [$net getITerms] {
      if {![$driver isOutputSignal]} {
        continue
      }
      set tied 1
      foreach mterm [[[$driver getInst] getMaster] getMTerms] {
        if {[$mterm getIoType] eq "INPUT" && [$mterm getSigType] eq "SIGNAL"} {
          set tied 0
        }
      }
    }
  }
  if {!$tied} {
    incr other
  }
}
puts $figures "reset_pins $reset_count"
puts $figures "reset_untimed $untimed"
puts $figures "reset_other $other"

set most_loads 0
set depth 0
set level [list [[$block findBTerm rst_n] getNet]]
set seen [dict create]
while {[llength $level] > 0} {
  set next {}
  foreach net $level {
    if {[dict exists $seen $net]} {
      continue
    }
    dict set seen $net 1
    set loads 0
    foreach iterm [$net getITerms] {
      if {![$iterm isInputSignal]} {
        continue
      }
      incr loads
      if {[dict exists $reset_pins $iterm]} {
        continue
      }
      foreach output [[$iterm getInst] getITerms] {
        if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
          lappend next [$output getNet]
        }
      }
    }
    set most_loads [expr {max($most_loads, $loads)}]
  }
  if {[llength $next] > 0} {
    incr depth
  }
  set level $next
}
puts $figures "reset_fanout $most_loads"
puts $figures "reset_depth $depth"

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
