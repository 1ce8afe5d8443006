# =============================================================================
# pnr_repair.tcl : timing repair settings for the unit layouts
# =============================================================================

# A unit's inputs feed its flops through little logic, and after clock tree
# synthesis the clock reaches those flops later than the 50 ps minimum input
# delay. Hold repair therefore buffers most input pins, more than the flow's
# default limit of 20 % of the cells, so the limit is raised here.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
