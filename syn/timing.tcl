# Worst slack per corner of one stage's result (TIMING_STAGE, default 1_synth).
source $::env(SCRIPTS_DIR)/load.tcl

set stage 1_synth
if { [info exists ::env(TIMING_STAGE)] } {
  set stage $::env(TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

# Routed results carry extracted parasitics and a built clock tree, earlier
# stages have ideal wires and clocks
set spef $::env(RESULTS_DIR)/$stage.spef
if { [file exists $spef] } {
  set_propagated_clock [all_clocks]
  read_spef $spef
}

set report $::env(REPORTS_DIR)/${stage}_timing.rpt
set out [open $report w]

# SUMMARY
# Slack is printed in ps, the library time unit. Every line between the
# summary markers is read by syn/report.py.
puts $out "summary"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $delay]
    puts $out [format "%s %s worst_slack_ps %.1f" $corner $check [expr {$slack * 1e12}]]
  }
}

# LAYOUT
# Standard cells leave out fillers, decaps and tap cells. Utilization is the
# area of the standard cells and macros over the core area.
if { [file exists $spef] } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cells 0
  set macros 0
  set used 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if { $type in {CORE_SPACER CORE_WELLTAP} } {
      continue
    }
    if { $type == "BLOCK" } {
      incr macros
    } else {
      incr cells
    }
    set used [expr {$used + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
  puts $out "cells $cells"
  puts $out "macros $macros"
  puts $out [format "core_area_um2 %.1f" $core_area]
  puts $out [format "utilization_pct %.1f" [expr {100.0 * $used / $core_area}]]

  # A signal net with two or more pins and no wire is unrouted
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if { $pins >= 2 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts $out "unrouted_nets $unrouted"
}

# UNIT BOUNDARY
# Hold on the paths that leave or enter the unit through its ports, where the
# neighbour's launch and capture are stand-ins given by the port delays
set boundary_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {side ends} [list input [list -from $boundary_inputs] output [list -to [all_outputs]]] {
    set paths [find_timing_paths {*}$ends -path_delay min -scenes $scene \
                 -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $out [format "%s %s_hold worst_slack_ps none" $corner $side]
    } else {
      set slack [get_property [lindex $paths 0] slack]
      puts $out [format "%s %s_hold worst_slack_ps %.1f" $corner $side $slack]
    }
  }
}
puts $out "end summary"
close $out

# WORST PATHS
report_checks -path_delay max -scenes WC -group_path_count 5 \
  -fields {slew cap fanout} -digits 1 >> $report
report_checks -path_delay min -scenes BC -group_path_count 5 \
  -fields {slew cap fanout} -digits 1 >> $report
