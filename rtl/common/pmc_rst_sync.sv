// =============================================================================
// pmc_rst_sync.sv : reset synchronizer wrapper
// =============================================================================

`include "pmc_assert.svh"

module pmc_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Asserted asynchronously, released on the second clock edge
  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  `PMC_ASSERT_CLK(HeldInReset, rst_ni || !rst_no, clk_i, 1'b1)

endmodule
