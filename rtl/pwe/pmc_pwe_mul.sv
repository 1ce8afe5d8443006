// =============================================================================
// pmc_pwe_mul.sv : pipelined exact multiplier from 16x16 products
// =============================================================================

module pmc_pwe_mul #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 16
) (
    input  logic             clk_i,
    input  logic [   AW-1:0] a_i,
    input  logic [   BW-1:0] b_i,
    output logic [AW+BW-1:0] p_o
);

  `include "pmc_assert.svh"

  // Latency is 1 + clog2(partial products): one stage of 16x16 products, then
  // one two-input add per stage.
  localparam int unsigned ChunkW = 16;
  localparam int unsigned NumA = (AW + ChunkW - 1) / ChunkW;
  localparam int unsigned NumB = (BW + ChunkW - 1) / ChunkW;
  localparam int unsigned NumProducts = NumA * NumB;
  localparam int unsigned Levels = $clog2(NumProducts);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned PW = AW + BW;

  logic [NumA*ChunkW-1:0] a_wide;
  logic [NumB*ChunkW-1:0] b_wide;

  assign a_wide = (NumA * ChunkW)'(a_i);
  assign b_wide = (NumB * ChunkW)'(b_i);

  // ===========================================================================
  // Partial products and adder tree
  // ===========================================================================

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = Leaves >> level;
    logic [PW-1:0] sum_q[Count];

    if (level == 0) begin : g_products
      for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
        if (leaf < NumProducts) begin : g_product
          localparam int unsigned IndexA = leaf / NumB;
          localparam int unsigned IndexB = leaf % NumB;
          localparam int unsigned Shift = ChunkW * (IndexA + IndexB);
          logic [2*ChunkW-1:0] product;
          logic [PW-1:0] placed;
          assign product = a_wide[IndexA*ChunkW+:ChunkW] * b_wide[IndexB*ChunkW+:ChunkW];
          assign placed  = PW'(product) << Shift;
          always_ff @(posedge clk_i) begin
            sum_q[leaf] <= placed;
          end
        end else begin : g_empty
          always_ff @(posedge clk_i) begin
            sum_q[leaf] <= '0;
          end
        end
      end
    end else begin : g_adds
      for (genvar node = 0; node < Count; node++) begin : g_node
        always_ff @(posedge clk_i) begin
          sum_q[node] <= g_level[level-1].sum_q[2*node] + g_level[level-1].sum_q[2*node+1];
        end
      end
    end
  end

  assign p_o = g_level[Levels].sum_q[0];

  `PMC_ASSERT_INIT(WidthsValid, AW >= 1 && BW >= 1)

endmodule
