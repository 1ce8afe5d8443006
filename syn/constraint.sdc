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

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Asynchronous inputs. At the top level the reset is released through a
# two-flop synchronizer and the alert enters a two-flop synchronizer, so
# neither has a timed path from the pin. A unit alone gets its reset from that
# synchronizer, so there the reset is an ordinary timed input, and only the
# limiter's alert input, which is synchronized inside the limiter, is false.
set_false_path -from [get_ports -quiet {vr_alert_i alert_i}]
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
