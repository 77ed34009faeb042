# =============================================================================
# gates_top.tcl : generic-gate netlist of nfm_top with RAM wrappers kept
# =============================================================================

yosys -import

set root    [file normalize [file join [file dirname [info script]] ..]]
set build   $::env(NFM_GATES_BUILD)
set netlist $::env(NFM_GATES_NETLIST)
set rams    {nfm_ram_1rw nfm_ram_1r1w}

file mkdir $build

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# slang reads every wrapper as a black box made from its own header, so the
# instances keep their parameters and no memory is elaborated.
set stubs [file join $build ram_blackboxes.sv]
set stub [open $stubs w]
foreach ram $rams {
  set text [read [set handle [open [file join $root rtl $ram.sv]]]]
  close $handle
  if { ![regexp {module\s.*?\n\);} $text header] } {
    error "gates_top.tcl: no module header in rtl/$ram.sv"
  }
  puts $stub "(* blackbox *)\n$header\nendmodule\n"
}
close $stub

set sources {}
set handle [open [file join $root rtl nfm_top.f]]
foreach line [split [read $handle] "\n"] {
  set name [string trim [lindex [split $line "//"] 0]]
  if { $name ne "" && [lsearch $rams [file rootname $name]] < 0 } {
    lappend sources [file join $root rtl $name]
  }
}
close $handle
if { [llength $sources] < 10 } {
  error "gates_top.tcl: rtl/nfm_top.f lists [llength $sources] sources"
}

read_slang {*}$sources $stubs --top nfm_top

# The slang black box has the port widths of one instance only. Each wrapper
# is read again from its RTL as a library cell, which hierarchy derives per
# instance, and the localparam that slang passed down is dropped.
foreach ram $rams {
  delete =$ram
  setparam -unset ADDR_W t:$ram
  read_verilog -sv -lib [file join $root rtl $ram.sv]
}

# -----------------------------------------------------------------------------
# Generic gates
# -----------------------------------------------------------------------------

# ABC is left out, because one flat netlist of this size takes it far longer
# than the rest of synthesis. The cells are the Yosys internal gate library.
synth -flatten -top nfm_top -noabc
opt_clean -purge
check -assert -noinit
tee -o [file join $build stat.txt] stat

# Verilator orders a vector as one signal, so a vector whose bits feed each
# other would look like a combinational loop. Internal nets go out one bit each.
splitnets
write_verilog -noattr $netlist
