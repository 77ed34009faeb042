# =============================================================================
# ram_map.tcl : map the wrappers' large arrays onto RAM macros
# =============================================================================

set ram_dir [file dirname [file normalize [info script]]]

yosys proc

yosys opt

yosys memory -nomap

# Large memories
set large_memories 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $path eq "" } {
    continue
  }
  set separator [string first "/" $path]
  set module [string range $path 0 [expr { $separator - 1 }]]
  set instance [string range $path [expr { $separator + 1 }] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  if { $width * $size > $::env(SYNTH_MEMORY_MAX_BITS) } {
    rtlil::set_attr -string $module $instance nfm_macro 1
    incr large_memories
  }
}

# Only the marked memories are offered to the mapper, and their logic cost
# makes flip-flops lose to any macro. A cost of a million per bit made the
# mapper fall back to flip-flops on every memory, so it is kept at 100.
if { $large_memories > 0 } {
  yosys memory_libmap -lib $ram_dir/fakeram.lib.txt -logic-cost-ram 100 a:nfm_macro
  yosys techmap -map $ram_dir/fakeram_map.v
  yosys opt_clean
}

yosys tee -o $::env(REPORTS_DIR)/synth_ram_map.txt stat -width
