# =============================================================================
# sta.tcl : corner timing of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Recovery and removal stay off until setup and hold are reported, so that a
# reset path never stands in for the worst setup or hold path of a unit.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/nfm_sta.txt
set paths_file  $::env(REPORTS_DIR)/nfm_sta_paths.txt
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

# -----------------------------------------------------------------------------
# Ideal reset network
# -----------------------------------------------------------------------------

# OpenSTA accepts set_ideal_network and ignores it, so the reset nets are made
# ideal by taking their pin loads off (set_load -subtract_pin_load 0) and
# keeping repair off them. Only placement builds their buffer tree. A reset
# net is ideal from an input port, or in nfm_top from a flop (the last stage
# of a reset synchronizer), through buffers and inverters to the reset pins.
# Any other reset net keeps its load and is counted in reset_other_nets.
set register_outputs [dict create]
if { $::env(DESIGN_NAME) eq "nfm_top" } {
  foreach pin [all_registers -output_pins] {
    dict set register_outputs [get_full_name $pin] 1
  }
}

# Nets from a reset pin back to its root
proc reset_root { net } {
  set drivers [sta::net_driver_pins $net]
  if { [llength $drivers] != 1 } {
    return {}
  }
  set driver [lindex $drivers 0]
  if { [$driver is_top_level_port] || [dict exists $::register_outputs [get_full_name $driver]] } {
    return [list $net]
  }
  set instance [get_cells -of_objects $driver]
  set cell [get_property $instance liberty_cell]
  if { ![get_property $cell is_buffer] && ![get_property $cell is_inverter] } {
    return {}
  }
  set input [get_pins -of_objects $instance -filter "direction == input"]
  set chain [reset_root [get_nets -of_objects $input]]
  if { $chain eq {} } {
    return {}
  }
  return [linsert $chain 0 $net]
}

set async_pins [all_registers -async_pins]
set reset_nets [dict create]
set reset_other 0
set async_nets [dict create]
foreach pin $async_pins {
  set net [get_nets -of_objects $pin]
  dict set async_nets [get_full_name $net] $net
}
dict for {name net} $async_nets {
  set chain [reset_root $net]
  if { $chain eq {} } {
    set driver [lindex [sta::net_driver_pins $net] 0]
    if { $driver eq "" || ![string match "TIE*" \
        [get_property [get_cells -of_objects $driver] ref_name]] } {
      incr reset_other
    }
    continue
  }
  foreach member $chain {
    dict set reset_nets [get_full_name $member] $member
  }
}
if { [dict size $reset_nets] == 0 } {
  error "sta.tcl: no reset net from a port or a synchronizer"
}
dict for {name net} $reset_nets {
  set_load -subtract_pin_load 0 $net
  set_dont_touch $net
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
# Setup and hold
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

set reset_endpoints [dict create]
foreach pin $async_pins {
  dict lappend reset_endpoints [unit_of [get_full_name $pin]] $pin
}

set summary {}
foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $kind]
    dict set summary ${check}_slack_$scene [picoseconds $slack]
  }
}

# Worst path and failing endpoints of one check per unit
proc unit_lines { check kind scene endpoints {failing_to {}} } {
  set failing {}
  set to [expr { $failing_to eq {} ? {} : [list -to $failing_to] }]
  foreach path [find_timing_paths -path_delay $kind -scenes $scene -slack_max 0 {*}$to \
      -group_path_count 1000000 -endpoint_path_count 1] {
    dict incr failing [unit_of [get_full_name [get_property $path endpoint]]]
  }

  set lines {}
  foreach unit [lsort [dict keys $endpoints]] {
    set path [lindex [find_timing_paths -path_delay $kind -scenes $scene \
      -to [dict get $endpoints $unit] -group_path_count 1] 0]
    set count [expr { [dict exists $failing $unit] ? [dict get $failing $unit] : 0 }]
    if { $path eq "" } {
      lappend lines [format "unit %-18s %-8s %-2s %10s %6d  none" $unit $check $scene - $count]
      continue
    }
    lappend lines [format "unit %-18s %-8s %-2s %10s %6d  %s -> %s" $unit $check $scene \
      [format "%.1f" [get_property $path slack]] $count \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  return $lines
}

# Setup is reported at WC and hold at BC, the corners that limit each.
set lines [concat [unit_lines setup max WC $endpoints] [unit_lines hold min BC $endpoints]]

# Worst paths
set paths [open $paths_file w]
puts $paths "\n# setup WC, register to register"
close $paths
report_checks -path_delay max -scenes WC -from [all_registers] -to [all_registers] \
  -fields $fields -digits 1 >> $paths_file

foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set paths [open $paths_file a]
    puts $paths "\n# $check $scene"
    close $paths
    report_checks -path_delay $kind -scenes $scene -fields $fields -digits 1 >> $paths_file
  }
}

# -----------------------------------------------------------------------------
# Recovery and removal
# -----------------------------------------------------------------------------

# With the checks on, the only paths that end at an asynchronous pin are the
# recovery (max) and removal (min) paths of the reset release.
set sta_recovery_removal_checks_enabled 1

foreach scene $::env(CORNERS) {
  foreach {check kind} {recovery max removal min} {
    set path [lindex [find_timing_paths -path_delay $kind -scenes $scene \
      -to $async_pins -group_path_count 1] 0]
    if { $path eq "" } {
      error "sta.tcl: no $check path at $scene"
    }
    dict set summary ${check}_slack_$scene [format "%.1f" [get_property $path slack]]
  }
}

# Recovery is reported at WC and removal at BC, as setup and hold are.
lappend lines {*}[unit_lines recovery max WC $reset_endpoints $async_pins] \
  {*}[unit_lines removal min BC $reset_endpoints $async_pins]

foreach scene $::env(CORNERS) {
  foreach {check kind} {recovery max removal min} {
    set paths [open $paths_file a]
    puts $paths "\n# $check $scene"
    close $paths
    report_checks -path_delay $kind -scenes $scene -to $async_pins -fields $fields \
      -digits 1 >> $paths_file
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

set report [open $report_file w]
puts $report [format "%-20s %d" instances [llength $instances]]
puts $report [format "%-20s %d" macros $macros]
puts $report [format "%-20s %s" setup_unbuffered [picoseconds $unbuffered_setup]]
dict for {name value} $summary {
  puts $report [format "%-20s %s" $name $value]
}
foreach name [lsort [dict keys $reset_nets]] {
  puts $report [format "%-20s %s" reset_ideal_net $name]
}
puts $report [format "%-20s %d" reset_other_nets $reset_other]

# Cells, flip-flops and macros per unit
foreach unit [lsort [dict keys $unit_cells]] {
  lassign [dict get $unit_cells $unit] count flops unit_macros
  puts $report [format "cells %-17s %8d %8d %6d" $unit $count $flops $unit_macros]
}

puts $report [join $lines "\n"]
set paths [open $paths_file r]
puts -nonewline $report [read $paths]
close $paths
close $report
file delete $paths_file

# -----------------------------------------------------------------------------
# Electrical violations left
# -----------------------------------------------------------------------------

# The reset nets and their flop pins are counted apart. An ideal net should
# show none, so a count here is a reset net that is not ideal.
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
