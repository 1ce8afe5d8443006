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
# Port budgets
# -----------------------------------------------------------------------------

# Where logic sits on both sides of a unit boundary, the driving unit's output
# delay and the receiving unit's input delay add up to at least the period,
# so that the two layouts together leave the path one period. The split
# follows the logic on each side. make elab lists every such boundary and
# checks it against this table. A row of a unit also serves the module of
# that unit that carries the port (pmc_pwe_coef for pmc_pwe).
set port_budgets {
  pmc_cpm core_emergency_now_o 1700
  pmc_ldo emergency_now_i      800
  pmc_cpm emergency_now_o      1650
  pmc_ddt emergency_now_i      850
  pmc_drp emergency_now_i      850
  pmc_ddt pre_skip_o           750
  pmc_ddt pre_throttle_o       750
  pmc_drp pre_skip_i           1750
  pmc_drp pre_throttle_i       1750
  pmc_ddt active_o             1600
  pmc_acc predict_i            900
  pmc_drp busy_o               1600
  pmc_acc droop_i              900
  pmc_seq droop_busy_i         900
  pmc_vtr droop_busy_i         900
  pmc_seq trim_o               1200
  pmc_vtr seq_i                1300
  pmc_reg seq_trim_i           1300
  pmc_vtr cmd_o                700
  pmc_vtr window_o             700
  pmc_seq trim_cmd_i           1800
  pmc_ldo window_i             1800
  pmc_ldo transfer_ok_o        1400
  pmc_vtr transfer_ok_i        1100
  pmc_seq domain_status_o      900
  pmc_reg seq_status_i         1600
  pmc_sbx status_o             1900
  pmc_reg sbx_status_i         600
  pmc_sbx active_o             2000
  pmc_evt record_o             2000
  pmc_evt record_valid_o       2000
  pmc_evt record_ready_i       2000
  pmc_reg coef_table_i         2000
  pmc_reg cal_table_o          2000
  pmc_reg coef_table_o         2000
  pmc_reg offset_table_o       2000
  pmc_reg pst_table_o          2000
}

set design [[ord::get_db_block] getName]
foreach {unit port delay} $port_budgets {
  if {$design ne $unit && ![string match "${unit}_*" $design]} {
    continue
  }
  set ports [get_ports -quiet [list $port "${port}\\\[*\\\]"]]
  if {[llength $ports] == 0} {
    continue
  }
  if {[string match *_o $port]} {
    set_output_delay -clock clk -reference_pin $port_reference -max $delay $ports
  } else {
    set_input_delay -clock clk -reference_pin $port_reference -max $delay $ports
  }
}

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------

# At the top level the reset is released through a two-flop synchronizer and
# the alert enters a two-flop synchronizer, so neither has a timed path from
# the pin. A unit alone gets its reset from that synchronizer, so there the
# reset is an ordinary timed input, and only the limiter's alert input, which
# is synchronized inside the limiter, is false.
set_false_path -from [get_ports -quiet {vr_alert_i alert_i}]

# The socket straps hold their values from before reset for as long as the
# block runs, so no path starts at them.
set_false_path -from [get_ports -quiet {sbx_socket_i* sbx_count_i* socket_i* count_i*}]
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
