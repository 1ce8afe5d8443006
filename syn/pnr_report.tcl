# =============================================================================
# pnr_report.tcl : layout figures of one unit at one corner
# =============================================================================

set corner      $::env(TIMING_CORNER)
set results_dir $::env(RESULTS_DIR)

foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_db $results_dir/6_final.odb
read_sdc $results_dir/6_final.sdc
read_spef $results_dir/6_final.spef
set_propagated_clock [all_clocks]

# cells and area
set block [ord::get_db_block]
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE BLOCK}} {
    incr cells
    set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  }
}
set core      [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts "pnr: cells $cells"
puts "pnr: area [format %.1f $area]"
puts "pnr: utilization [format %.1f [expr {100.0 * $area / $core_area}]]"

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}
      && [$net getITermCount] + [$net getBTermCount] > 1
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr: unrouted $unrouted"

report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_checks -path_delay max -group_path_count 3 -format end -digits 1
report_checks -path_delay min -group_path_count 3 -format end -digits 1
