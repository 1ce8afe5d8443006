// =============================================================================
// pmc_lim_current.sv : interval current from domain power and 1/V
// =============================================================================

module pmc_lim_current
  import pmc_pkg::*;
  import pmc_lim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                              clear_i,
    input logic                              sample_i,
    input logic [NumDomains-1:0][PowerW-1:0] power_i,
    input logic [NumDomains-1:0][ VinvW-1:0] vinv_i,

    output current_t current_o
);

  `include "pmc_assert.svh"

  localparam int unsigned IndexW = $clog2(NumDomains);

  localparam current_t CurrentMax = '1;

  logic                         multiply_q;
  logic                         add_q;
  logic                         done_q;
  logic     [       IndexW-1:0] index_q;
  logic     [CurrentPowerW-1:0] power_q;
  vinv_t                        vinv_q;
  logic     [ CurrentProdW-1:0] prod_q;
  logic     [  CurrentSumW-1:0] sum_q;
  current_t                     current_q;

  // ===========================================================================
  // One domain per cycle
  // ===========================================================================

  logic     [       IndexW-1:0] next_index;
  logic                         last;

  // Operands are registered one cycle ahead, so the multiply starts from flops
  assign next_index = sample_i ? '0 : index_q + 1'b1;
  assign last       = index_q == IndexW'(NumDomains - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_q <= 1'b0;
      add_q      <= 1'b0;
      done_q     <= 1'b0;
      index_q    <= '0;
      power_q    <= '0;
      vinv_q     <= '0;
      prod_q     <= '0;
      sum_q      <= '0;
      current_q  <= '0;
    end else if (clear_i) begin
      multiply_q <= 1'b0;
      add_q      <= 1'b0;
      done_q     <= 1'b0;
      index_q    <= '0;
    end else begin
      add_q  <= multiply_q;
      done_q <= add_q & ~multiply_q;

      if (sample_i) begin
        multiply_q <= 1'b1;
        index_q    <= '0;
        sum_q      <= '0;
      end else if (multiply_q) begin
        multiply_q <= ~last;
        index_q    <= next_index;
      end

      if (sample_i || (multiply_q && !last)) begin
        power_q <= power_i[next_index][CurrentPowerShift+:CurrentPowerW];
        vinv_q  <= vinv_i[next_index];
      end

      if (multiply_q) prod_q <= power_q * vinv_q;
      if (add_q) sum_q <= sum_q + CurrentSumW'(prod_q);

      if (done_q) begin
        current_q <= (|sum_q[CurrentSumW-1:CurrentOutShift+CurrentW]) ? CurrentMax :
            sum_q[CurrentOutShift+:CurrentW];
      end
    end
  end

  assign current_o = current_q;

  `PMC_ASSERT(IndexInRange, !multiply_q || index_q < IndexW'(NumDomains))
  `PMC_ASSERT(SampleNotInFlight, !(sample_i && (multiply_q || add_q || done_q)))

endmodule
