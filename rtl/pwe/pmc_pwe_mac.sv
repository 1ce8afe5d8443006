// =============================================================================
// pmc_pwe_mac.sv : one 16x12 multiply-accumulate lane
// =============================================================================

module pmc_pwe_mac
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                          valid_i,
    input  logic                          first_i,
    input  coef_t                         coef_i,
    input  event_delta_t                  delta_i,
    output logic         [CoefW+EventW:0] sum_o
);

  `include "pmc_assert.svh"

  logic [CoefW+EventW-1:0] product_q;
  logic                    product_valid_q;
  logic                    product_first_q;
  logic [  CoefW+EventW:0] sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
    end else begin
      product_valid_q <= valid_i;
      product_first_q <= first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= coef_i * delta_i;
    if (product_valid_q) begin
      sum_q <= product_first_q ? (CoefW + EventW + 1)'(product_q) :
          sum_q + (CoefW + EventW + 1)'(product_q);
    end
  end

  assign sum_o = sum_q;

endmodule
