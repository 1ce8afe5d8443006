// =============================================================================
// pmc_sync.sv : two-flop synchronizer wrapper
// =============================================================================

`include "pmc_assert.svh"

module pmc_sync #(
    parameter int               Width      = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  // Each bit is synchronized on its own, so a bus must be Gray coded or
  // held stable across the transfer.
  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= data_i;
      sync_q <= meta_q;
    end
  end

  assign data_o = sync_q;

  `PMC_ASSERT_INIT(WidthValid, Width >= 1)

endmodule
