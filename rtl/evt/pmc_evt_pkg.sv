// =============================================================================
// pmc_evt_pkg.sv : telemetry ingest local types
// =============================================================================

package pmc_evt_pkg;

  // framer state
  typedef enum logic [1:0] {
    FrameBeat0   = 2'd0,
    FrameBeat1   = 2'd1,
    FrameBeat2   = 2'd2,
    FrameDiscard = 2'd3
  } frame_state_e;

  localparam int unsigned RecordFifoDepth = 2;

endpackage
