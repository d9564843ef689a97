# Synthesis and timing of one top module on the ASAP7 slow corner.
# Words: top module, file list, constraints, output folder, threads, then
# optional -parameter NAME=VALUE (repeatable), -blackbox MODULE (repeatable),
# -stages DIR and -netlist_only.

set usage "usage: gatesyn synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS\
  ?-parameter NAME=VALUE ..? ?-blackbox MODULE ..? ?-stages DIR? ?-netlist_only?"
if {[llength $argv] < 5} {
  puts stderr $usage
  exit 2
}
lassign $argv top file_list sdc out_dir threads

# OPTIONS
# A netlist for an equivalence check or a gate-level run is written with its
# stages, and the timing reports and the verdict on the clock are left out.
set parameters {}
set boxes {}
set stages_dir ""
set netlist_only 0
set options [lrange $argv 5 end]
while {[llength $options] > 0} {
  set options [lassign $options option]
  switch -- $option {
    -parameter {
      set options [lassign $options value]
      lappend parameters -parameter $value
    }
    -blackbox {
      set options [lassign $options value]
      lappend boxes -blackbox $value
    }
    -stages {
      set options [lassign $options stages_dir]
    }
    -netlist_only {
      set netlist_only 1
    }
    default {
      puts stderr $usage
      exit 2
    }
  }
}

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  puts stderr "synth: FLOW_HOME names no flow installation"
  exit 2
}

# UNITS KEPT AS MODULES
# The units below the top stay apart, so that area is reported per unit and
# path names carry the unit. Their own submodules are flattened into them.
set units {
  rcc_csr
  rcc_ingress
  rcc_ctx_store
  rcc_tx_pacer
  rcc_tx_arbiter
  rcc_grant_sched
  rcc_grant_pacer
  rcc_timer
  rcc_path_sel
}

# FILE LIST
# Paths count from the current folder, as for the other tools of the build.
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set words [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend files {*}[read_file_list [lindex $words $index]]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "synth: $path: option $word is not handled"
    } else {
      lappend files $word
    }
    incr index
  }
  return $files
}

set sources [read_file_list $file_list]

# LIBRARIES
# Slow corner, regular threshold voltage. The standard cells come first,
# because the first library sets the time unit (ps). The memory macros come
# last.
set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [glob -directory $lib_dir fakeram*.lib]]

foreach lib [concat $cell_libs $macro_libs] {
  if {![file exists $lib]} {
    puts stderr "synth: missing Liberty file $lib"
    exit 2
  }
}

set_thread_count $threads
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs

# Fractional drive strengths congest the rows, and scan flops and clock
# gates are left to later steps, as in the platform's own flow.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
# The decision queue (32 entries of 256 bits) is built from registers on
# purpose, because it hands out two entries per beat. The limit stays low
# enough to catch any other table that should be a macro.
set_memory_limit 8192

# Each name ends in a one-character pattern, so that a unit that the top does
# not instantiate yet is passed over with a warning instead of an error.
set_keep_hierarchy {*}[lmap unit $units {string cat [string range $unit 0 end-1] ?}]
set_design_rules -same_polarity
set_reset_inputs rst_n
# A black box is named by its parameters, so that one with several sets of
# values becomes several boxes, as in the reference of the equivalence check.
if {[llength $boxes] > 0} {
  lappend boxes -boxes_by_parameters
}
read_rtl -top $top {*}$parameters {*}$boxes {*}$sources
read_sdc $sdc

file mkdir $out_dir
if {$stages_dir ne ""} {
  file delete -force $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}

if {$netlist_only} {
  write_netlist $out_dir/$top.v
  report_results > $out_dir/results.txt
  puts "synth: netlist of $top written"
  exit 0
}

# REPORTS
file delete -force $out_dir/unit_paths.txt $out_dir/register_paths.txt
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_memories > $out_dir/memories.txt
report_wns -digits 1 > $out_dir/wns.txt
report_tns -digits 1 > $out_dir/tns.txt
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out_dir/failing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.txt

# FAILING ENDPOINTS BY UNIT AND REGISTER
# A unit is the first level of the endpoint's cell name, after its pin is
# taken off. A cell directly in the top module, which is every cell when a
# unit is synthesized alone, counts as (top). A register drops its bit
# indexes and the cell suffix, so that the bits of one word count together.
proc register_of {pin} {
  regsub -all {\[[0-9]+\]} $pin "" name
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name "" name
  return $name
}

set channel [open $out_dir/failing.txt r]
set units_failing [dict create]
set groups [dict create]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set cell [string range $end 0 [expr {[string last / $end] - 1}]]
  set unit [expr {[string first / $cell] < 0 ? "(top)" : [lindex [split $cell /] 0]}]
  foreach {table key} [list units_failing $unit groups [register_of $end]] {
    if {![dict exists [set $table] $key]} {
      dict set $table $key [list 0 $slack $end $start]
    }
    lassign [dict get [set $table] $key] count worst worst_end worst_start
    dict set $table $key [list [incr count] $worst $worst_end $worst_start]
  }
}
close $channel

set channel [open $out_dir/failing_summary.txt w]
puts $channel "Failing endpoints per unit: count, worst slack (ps), worst endpoint, its start"
foreach unit [lsort [dict keys $units_failing]] {
  puts $channel "$unit [join [dict get $units_failing $unit] { }]"
}
puts $channel ""
puts $channel "Failing registers and macro pins: name, bits, worst slack (ps), worst start"
set worst_ends {}
foreach {key value} [lsort -stride 2 -real -index {1 1} [dict get $groups]] {
  lassign $value count worst worst_end worst_start
  puts $channel "$key $count $worst [register_of $worst_start]"
  lappend worst_ends $worst_end
}
close $channel

# Full paths to the ten worst registers, one each
# An end point of a unit synthesized alone can be one of its output ports.
foreach end [lrange $worst_ends 0 9] {
  set target [get_pins -quiet $end]
  if {[llength $target] == 0} {
    set target [get_ports $end]
  }
  report_checks -path_count 1 -digits 1 -to $target >> $out_dir/register_paths.txt
}

foreach unit [lsort [dict keys $units_failing]] {
  if {$unit ne "(top)"} {
    report_checks -path_count 1 -digits 1 -to [get_cells $unit/*] >> $out_dir/unit_paths.txt
  }
}

# VERDICT
# A missed clock fails the step once every report is written.
set slack [worst_slack -max]
if {$slack >= 1e29} {
  puts stderr "synth: no path of $top is timed"
  exit 1
}
if {$slack < 0} {
  puts stderr [format "synth: %s misses the clock, worst slack %.1f ps, total %.1f ps" \
    $top $slack [total_negative_slack -max]]
  exit 1
}
puts [format "synth: %s meets the clock, worst slack %.1f ps" $top $slack]
