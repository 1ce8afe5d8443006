# =============================================================================
# constraint.sdc : 400 MHz clock and port delays
# =============================================================================

# ASAP7 libraries are in picoseconds
set clock_period 2500
set input_max    500
set input_min    50
set output_max   500
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port reference
# -----------------------------------------------------------------------------

# The flop at the far end of every port sits on the same clock tree as this
# block's own flops. Port delays are therefore counted from the clock as one
# of the block's flops sees it, not from the ideal edge at clk_i. After clock
# tree synthesis the reference pin carries the tree's insertion delay at each
# corner, so an input's setup check no longer gains that delay and its hold
# check asks only for the skew between two leaves. Before the tree is built
# the reference is the ideal edge, as for every flop. The 50 ps uncertainty
# stands for the skew and jitter between this block's leaf and the far one.
# The reference is the first rising-edge standard-cell flop by name, so the
# choice is the same in every run of one netlist.
set reference_flops {}
foreach pattern {DFFH* DFFASRH*} {
  foreach cell [get_cells -hierarchical -quiet -filter "ref_name =~ $pattern"] {
    lappend reference_flops [get_full_name $cell]
  }
}
set reference_flops [lsort $reference_flops]
if {[llength $reference_flops] == 0} {
  error "constraint.sdc: no flop to serve as the port reference"
}
set port_reference [get_pins [lindex $reference_flops 0]/CLK]

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -reference_pin $port_reference -max $input_max  $data_inputs
set_input_delay  -clock clk -reference_pin $port_reference -min $input_min  $data_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $output_min [all_outputs]

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------

# At the top level the reset is released through a two-flop synchronizer and
# the alert enters a two-flop synchronizer, so neither has a timed path from
# the pin. A unit alone gets its reset from that synchronizer, so there the
# reset is an ordinary timed input, and only the limiter's alert input, which
# is synchronized inside the limiter, is false.
set_false_path -from [get_ports -quiet {vr_alert_i alert_i}]
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
