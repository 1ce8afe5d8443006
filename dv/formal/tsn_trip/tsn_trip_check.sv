// =============================================================================
// tsn_trip_check.sv : proof harness for the latched critical trip
// =============================================================================

`include "pmc_assert.svh"

module tsn_trip_check
  import pmc_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        ths_tvalid_i,
  input logic [31:0] ths_tdata_i,
  input timebase_t   timebase_i,
  input cfg_tsn_t    cfg_i,
  input table_req_t  table_i,
  input logic        clear_i
);

  logic        ths_tready;
  table_rsp_t  table_rsp;
  thermal_t    thermal;
  tsn_status_t status;
  logic        crit_trip;

  pmc_tsn u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ths_tvalid_i (ths_tvalid_i),
    .ths_tready_o (ths_tready),
    .ths_tdata_i  (ths_tdata_i),
    .timebase_i   (timebase_i),
    .cfg_i        (cfg_i),
    .table_i      (table_i),
    .table_o      (table_rsp),
    .clear_i      (clear_i),
    .thermal_o    (thermal),
    .status_o     (status),
    .crit_trip_o  (crit_trip)
  );

  // ===========================================================================
  // Trip holds until reset
  // ===========================================================================

  logic past_valid_q = 1'b0;
  logic past_reset_released_q;
  logic past_trip_q;

  always @(posedge clk_i) begin
    past_valid_q          <= 1'b1;
    past_reset_released_q <= rst_ni;
    past_trip_q           <= crit_trip;
  end

  // the proof starts in reset, as the block does after power-up
  always @(posedge clk_i) begin
    if (!past_valid_q) begin
      StartInReset: assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (past_valid_q && past_reset_released_q && rst_ni && past_trip_q) begin
      TripHolds: assert (crit_trip);
    end
    if (rst_ni) begin
      StatusMirrorsTrip: assert (status.critical == crit_trip);
    end
  end

  // the trip can be reached, so the proof is not vacuous
  always @(posedge clk_i) begin
    if (past_valid_q && rst_ni) begin
      TripReached: cover (crit_trip);
      TripAfterRecord: cover (crit_trip && cfg_i.critical > 12'sd0);
    end
  end

endmodule
