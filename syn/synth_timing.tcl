# =============================================================================
# synth_timing.tcl : cell count, area and setup slack at one corner
# =============================================================================

set corner      $::env(TIMING_CORNER)
set results_dir $::env(RESULTS_DIR)

foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_db $results_dir/1_synth.odb
read_sdc $::env(SDC_FILE)

# Resets are not buffered before placement, so only data pins are timed here.
set_false_path -to [all_registers -async_pins]

# The synchronized reset reaches every flop through one net, which becomes a
# buffered tree only in the layout, so its paths are timed there. Other
# high-fanout nets are buffered here, as the flow does after placement.
set_false_path -from [get_cells -hierarchical *rst_sync*]
repair_design

set block [ord::get_db_block]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts "synth: $corner cells [llength [$block getInsts]]"
puts "synth: $corner area [format %.1f $area] um2"
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_checks -path_delay max -group_path_count 10 -format end -digits 1
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
