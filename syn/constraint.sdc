# =============================================================================
# constraint.sdc : core clock and port budgets for every unit
# =============================================================================

# ASAP7 libraries are in picoseconds and femtofarads.
set clk_period 1739

set clk_port_name     clk
set reset_port_name   rst_n
set input_delay_max   [expr { round(0.35 * $clk_period) }]
set input_delay_min   30
set output_delay_max  [expr { round(0.35 * $clk_period) }]
set output_delay_min  -30
set port_driver       BUFx2_ASAP7_75t_R
set port_load         4

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Every port is a flop-to-flop budget shared with the neighbor. The minimum
# input delay is the fastest neighbor clock-to-output, and the negative minimum
# output delay is the hold time that the receiving flop needs.
set data_inputs [all_inputs -no_clocks]

# The neighbors' flops hang on the same balanced clock tree as this block's,
# so port delays are measured from the clock at one of its own flops. Before
# clock tree synthesis that is the ideal edge. Measured from the ideal edge
# after it, every input would fail hold by the whole insertion delay.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]] } {
    set reference_pin $pin
    break
  }
}
if { $reference_pin eq "" } {
  error "constraint.sdc: no flip-flop to take the port clock from"
}
set reference [list -clock clk -reference_pin $reference_pin]

set_input_delay  -max $input_delay_max  {*}$reference $data_inputs
set_input_delay  -min $input_delay_min  {*}$reference $data_inputs
set_output_delay -max $output_delay_max {*}$reference [all_outputs]
set_output_delay -min $output_delay_min {*}$reference [all_outputs]

set_driving_cell -lib_cell $port_driver $data_inputs
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# Inside a unit, rst_n comes from the reset synchronizer in nfm_top and keeps
# the port budgets above, so its release is timed as recovery and removal at
# the unit's reset flops. Synthesis timing treats the reset nets from a port
# or a synchronizer as ideal, because they have no buffer tree before
# placement. At nfm_top rst_n is the raw asynchronous reset, which reaches
# only the synchronizer chain, so the false path below is safe and nothing
# else is excepted. Its assertion also reaches the receive ready synchronizer
# in nfm_rx through pbuf_ready, an asynchronous path that this false path
# rightly leaves untimed. por_n and the ready synchronizer need no exception
# of their own.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "nfm_top" } {
  set_false_path -from [get_ports $reset_port_name]
}
