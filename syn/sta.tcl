# =============================================================================
# sta.tcl : corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal are left to the placed design, because the reset net
# has no buffer tree before placement and its slew would swamp the report.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/nfm_sta.txt
set fields {input_pin fanout slew capacitance}

# Unit of a pin or instance
# A name starts with the unit instance and a dot in a flat netlist, or a
# slash where synthesis kept the unit's hierarchy. Any other name belongs to
# the top module itself.
proc unit_of { name } {
  if { [regexp {^(u_[A-Za-z0-9_]+)[./]} $name match unit] } {
    return $unit
  }
  return $::env(DESIGN_NAME)
}

proc picoseconds { seconds } {
  return [format "%.1f" [expr { $seconds * 1e12 }]]
}

# Cells, flip-flops and macros per unit, counted before repair buffers
set unit_cells [dict create]
foreach instance [get_cells *] {
  set unit [unit_of [get_full_name $instance]]
  set cell [get_property $instance ref_name]
  dict update unit_cells $unit counts {
    if { ![info exists counts] } {
      set counts {0 0 0}
    }
    lset counts 0 [expr { [lindex $counts 0] + 1 }]
    if { [string match "DFF*" $cell] || [string match "ASYNC_DFF*" $cell] } {
      lset counts 1 [expr { [lindex $counts 1] + 1 }]
    }
    if { [string match "fake*" $cell] } {
      lset counts 2 [expr { [lindex $counts 2] + 1 }]
    }
  }
}

# Electrical repair
# Yosys does not see the RAM macro pin loads, so nets into the macros leave
# synthesis far over the slew and capacitance limits. The resizer buffers them
# as placement would, with no wire parasitics, before slack is reported.
set unbuffered_setup [sta::worst_slack_scene [sta::find_scene WC] max]
repair_design -pre_placement

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set endpoints [dict create $::env(DESIGN_NAME) [all_outputs]]
set macros 0
set instances [get_cells *]
foreach instance $instances {
  set unit [unit_of [get_full_name $instance]]
  set cell [get_property $instance ref_name]
  dict lappend endpoints $unit $instance
  if { [string match "fake*" $cell] } {
    incr macros
  }
}

set report [open $report_file w]
puts $report [format "%-20s %d" instances [llength $instances]]
puts $report [format "%-20s %d" macros $macros]
puts $report [format "%-20s %s" setup_unbuffered [picoseconds $unbuffered_setup]]
foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $kind]
    puts $report [format "%-20s %s" ${check}_slack_$scene [picoseconds $slack]]
  }
}

# Cells, flip-flops and macros per unit
foreach unit [lsort [dict keys $unit_cells]] {
  lassign [dict get $unit_cells $unit] count flops unit_macros
  puts $report [format "cells %-17s %8d %8d %6d" $unit $count $flops $unit_macros]
}

# -----------------------------------------------------------------------------
# Worst path and failing endpoints per unit
# -----------------------------------------------------------------------------

# Setup is reported at WC and hold at BC, the corners that limit each.
foreach {check kind scene} {setup max WC hold min BC} {
  set failing {}
  foreach path [find_timing_paths -path_delay $kind -scenes $scene -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
    dict incr failing [unit_of [get_full_name [get_property $path endpoint]]]
  }

  foreach unit [lsort [dict keys $endpoints]] {
    set path [lindex [find_timing_paths -path_delay $kind -scenes $scene \
      -to [dict get $endpoints $unit] -group_path_count 1] 0]
    set count [expr { [dict exists $failing $unit] ? [dict get $failing $unit] : 0 }]
    if { $path eq "" } {
      puts $report [format "unit %-18s %-5s %-2s %10s %6d  none" $unit $check $scene - $count]
      continue
    }
    puts $report [format "unit %-18s %-5s %-2s %10s %6d  %s -> %s" $unit $check $scene \
      [format "%.1f" [get_property $path slack]] $count \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
}
close $report

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

set report [open $report_file a]
puts $report "\n# setup WC, register to register"
close $report
report_checks -path_delay max -scenes WC -from [all_registers] -to [all_registers] \
  -fields $fields -digits 1 >> $report_file

foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set report [open $report_file a]
    puts $report "\n# $check $scene"
    close $report
    report_checks -path_delay $kind -scenes $scene -fields $fields -digits 1 >> $report_file
  }
}

# -----------------------------------------------------------------------------
# Electrical violations left
# -----------------------------------------------------------------------------

# The reset net and its flop pins are counted apart, because only placement
# gives that net its buffer tree.
set electrical_file $::env(REPORTS_DIR)/nfm_electrical.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $electrical_file

set reset_violations 0
set other_violations 0
set electrical [open $electrical_file r]
foreach line [split [read $electrical] "\n"] {
  if { ![string match "*VIOLATED*" $line] } {
    continue
  }
  if { [regexp {^(rst_n|\S+/(RESETN|SETN)) } $line] } {
    incr reset_violations
  } else {
    incr other_violations
  }
}
close $electrical

set report [open $report_file a]
puts $report "\n# electrical violations left"
puts $report [format "%-20s %d" reset_net $reset_violations]
puts $report [format "%-20s %d" other $other_violations]
close $report
