# Worst slack per corner of one stage's result (TIMING_STAGE, default 1_synth).
source $::env(SCRIPTS_DIR)/load.tcl

set stage 1_synth
if { [info exists ::env(TIMING_STAGE)] } {
  set stage $::env(TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

# Routed results carry extracted parasitics, earlier stages have ideal wires
set spef $::env(RESULTS_DIR)/$stage.spef
if { [file exists $spef] } {
  read_spef $spef
}

set report $::env(REPORTS_DIR)/${stage}_timing.rpt
set out [open $report w]

# SUMMARY
# Slack is printed in ps, the library time unit.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $delay]
    puts $out [format "%s %s worst_slack_ps %.1f" $corner $check [expr {$slack * 1e12}]]
  }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
if { [file exists $spef] } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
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
close $out

# WORST PATHS
report_checks -path_delay max -scenes WC -group_path_count 5 \
  -fields {slew cap fanout} -digits 1 >> $report
report_checks -path_delay min -scenes BC -group_path_count 5 \
  -fields {slew cap fanout} -digits 1 >> $report
