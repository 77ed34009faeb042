# =============================================================================
# pnr_sta.tcl : corner timing and routing figures of the final layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  error "pnr_sta.tcl: no extracted parasitics in $spef_file"
}
read_spef $spef_file
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

set logic_cells 0
set macros 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  set type [$master getType]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { $type eq "BLOCK" } {
    incr macros
    set cell_area [expr { $cell_area + $area }]
  } elseif { $type eq "CORE" } {
    incr logic_cells
    set cell_area [expr { $cell_area + $area }]
  }
}

set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------

# A signal net with fewer than two pins needs no wire and is not counted.
set routed_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

set report [open $::env(REPORTS_DIR)/nfm_pnr.txt w]
puts $report [format "%-20s %d" logic_cells $logic_cells]
puts $report [format "%-20s %d" macros $macros]
puts $report [format "%-20s %.1f" core_area_um2 $core_area]
puts $report [format "%-20s %.1f" utilization_pct [expr { 100.0 * $cell_area / $core_area }]]
puts $report [format "%-20s %d" routed_nets $routed_nets]
puts $report [format "%-20s %d" unrouted_nets $unrouted_nets]
foreach scene $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    set scene_handle [sta::find_scene $scene]
    set worst [expr { [sta::worst_slack_scene $scene_handle $kind] * 1e12 }]
    set total [expr { [sta::total_negative_slack_scene_cmd $scene_handle $kind] * 1e12 }]
    puts $report [format "%-20s %.1f" ${check}_worst_$scene $worst]
    puts $report [format "%-20s %.1f" ${check}_tns_$scene $total]
  }
}
close $report
