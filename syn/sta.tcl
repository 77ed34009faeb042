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

# Electrical repair
# Yosys does not see the RAM macro pin loads, so nets into the macros leave
# synthesis far over the slew and capacitance limits. The resizer buffers them
# as placement would, with no wire parasitics, before slack is reported.
set unbuffered_setup [sta::worst_slack_scene [sta::find_scene WC] max]
repair_design -pre_placement

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set instances [get_cells *]
set macros 0
foreach instance $instances {
  if { [string match "fake*" [get_property $instance ref_name]] } {
    incr macros
  }
}

set report [open $report_file w]
puts $report [format "%-16s %d" instances [llength $instances]]
puts $report [format "%-16s %d" macros $macros]
puts $report [format "%-16s %.1f" setup_unbuffered [expr { $unbuffered_setup * 1e12 }]]
foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $kind]
    puts $report [format "%-16s %.1f" ${check}_slack_$scene [expr { $slack * 1e12 }]]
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
puts $report [format "%-16s %d" reset_net $reset_violations]
puts $report [format "%-16s %d" other $other_violations]
close $report
