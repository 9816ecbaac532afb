source $::env(SCRIPTS_DIR)/load.tcl

load_design 1_synth.odb 1_synth.sdc

# GROUPS
# An endpoint group and an optional startpoint group, each an instance or a
# register below one. Flop instances keep their register names after
# synthesis. A star stands for every flop of the block.
set groups {
  {* *}
  {u_timebase/u_gen {}}
  {u_timebase/u_gen/align_offset_q {}}
  {u_timebase/u_gen/align_offset_q u_regs/cfg_active_o}
  {u_timebase/u_gen/dividend_q {}}
  {u_regs/u_check {}}
  {u_regs/u_check/bytes_q {}}
  {u_regs/u_check/drain_q {}}
  {u_regs/u_check/drain_q u_regs/u_check/bytes_q}
}
set report $::env(REPORTS_DIR)/1_synth_paths.rpt
set out [open $report w]

# FLOP PINS
# Pins of every flop below an instance or of one register
proc group_pins { prefix pin_name } {
  if { $prefix == "*" } {
    set kind [expr { $pin_name == "D" ? "-data_pins" : "-clock_pins" }]
    return [all_registers -edge_triggered $kind]
  }
  set pins {}
  foreach inst [[ord::get_db_block] getInsts] {
    set name [$inst getName]
    if { ![[$inst getMaster] isSequential] } {
      continue
    }
    set rest [string range $name [string length $prefix] end]
    if { [string first $prefix $name] != 0 || ![regexp {^(/|\\\[|\$)} $rest] } {
      continue
    }
    foreach iterm [$inst getITerms] {
      set mterm [$iterm getMTerm]
      if { [$mterm getName] == $pin_name } {
        lappend pins [sta::find_pin "$name/$pin_name"]
      }
    }
  }
  return $pins
}

# The path's pins run from its endpoint back through the launching flop to the
# clock source
proc launch_flop { pins } {
  foreach pin [lreverse $pins] {
    set inst_name [file dirname [get_full_name $pin]]
    set inst [[ord::get_db_block] findInst [string map {[ \\[ ] \\]} $inst_name]]
    if { $inst != "NULL" && [[$inst getMaster] isSequential] } {
      return $inst_name
    }
  }
  return unknown
}

# SUMMARY
# One line per group: worst slack in ps and the path's launching flop
foreach group $groups {
  lassign $group to from
  set label [string trim "$to $from"]
  set args [list -to [group_pins $to D]]
  if { $from != "" } {
    lappend args -from [group_pins $from CLK]
  }
  set path_end ""
  if { [llength [lindex $args 1]] > 0 && [llength [lindex $args end]] > 0 } {
    set path_end [lindex [find_timing_paths -path_delay max -scenes WC {*}$args] 0]
  }
  if { $path_end == "" } {
    puts $out "group [join $label ,] none"
    continue
  }
  set start [launch_flop [[$path_end path] pins]]
  puts $out [format "group %s %.1f %s" [join $label ,] [expr {[$path_end slack] * 1e12}] $start]
  set checks($label) $args
}
close $out

# WORST PATHS
foreach group $groups {
  set label [string trim [join $group]]
  if { [info exists checks($label)] } {
    report_checks -path_delay max -scenes WC {*}$checks($label) -group_path_count 1 \
      -fields {fanout} -digits 1 >> $report
  }
}
