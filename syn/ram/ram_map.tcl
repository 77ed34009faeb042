# =============================================================================
# ram_map.tcl : map the wrappers' large arrays onto RAM macros
# =============================================================================

set ram_dir [file dirname [file normalize [info script]]]

yosys proc

yosys opt

yosys memory -nomap

# Large memories
set large_memories {}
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
    dict set large_memories $path [list $size $width 0 {}]
  }
}

# Only the marked memories are offered to the mapper, and their logic cost
# makes flip-flops lose to any macro. A cost of a million per bit made the
# mapper fall back to flip-flops on every memory, so it is kept at 100.
if { [dict size $large_memories] > 0 } {
  yosys memory_libmap -lib $ram_dir/fakeram.lib.txt -logic-cost-ram 100 a:nfm_macro
}

# Macros per memory
# The mapper names each macro after its memory with two index suffixes.
set library [open $ram_dir/fakeram.lib.txt r]
set macro_types [regexp -all -inline -line {^ram block (\S+)} [read $library]]
close $library
foreach {line type} $macro_types {
  set cells [string trim [tee -q -s result.string select -list t:$type]]
  foreach cell [split $cells "\n"] {
    if { $cell eq "" } {
      continue
    }
    set memory [regsub {\.[0-9]+\.[0-9]+$} $cell ""]
    if { ![dict exists $large_memories $memory] } {
      error "ram_map.tcl: macro $cell belongs to no large memory"
    }
    lassign [dict get $large_memories $memory] size width count mapped_type
    if { $mapped_type ne "" && $mapped_type ne $type } {
      error "ram_map.tcl: $memory maps to both $mapped_type and $type"
    }
    dict set large_memories $memory [list $size $width [expr { $count + 1 }] $type]
  }
}

# A large memory left without a macro has fallen back to flip-flops.
set report [open $::env(REPORTS_DIR)/synth_ram_arrays.txt w]
dict for {memory fields} $large_memories {
  lassign $fields size width count type
  if { $count == 0 } {
    close $report
    error "ram_map.tcl: $memory (${size}x${width}) is not on a macro"
  }
  set macro [string tolower [string trim [string map {$__NFM_RAM_ fakeram7_ $__NFM_RF_ fakeregfile_} $type] _]]
  set separator [string first "/" $memory]
  set module [string range $memory 0 [expr { $separator - 1 }]]
  set name [string range $memory [expr { $separator + 1 }] end]
  set dollar [string first "$" $module]
  if { $dollar >= 0 } {
    set module [string range $module [expr { $dollar + 1 }] end]
  }
  puts $report [format "%-60s %6d x %-4d %9d  %-20s %4d" $module/$name $size $width \
    [expr { $size * $width }] $macro $count]
}
close $report

if { [dict size $large_memories] > 0 } {
  yosys techmap -map $ram_dir/fakeram_map.v
  yosys opt_clean
}

yosys tee -o $::env(REPORTS_DIR)/synth_ram_map.txt stat -width
