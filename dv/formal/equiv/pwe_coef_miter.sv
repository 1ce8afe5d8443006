// =============================================================================
// pwe_coef_miter.sv : coefficient unit against mutant pwe-01
// =============================================================================

// The control task proves every comparison but the write data with nothing
// assumed. The energy and reach tasks define ENERGY and take those
// comparisons as given, which is sound because they hold in every run.
`ifdef ENERGY
`define PWE_CONTROL_CHECK assume
`else
`define PWE_CONTROL_CHECK assert
`endif

module pwe_coef_miter
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         record_valid_i,
    input record_t                      record_i,
    input logic                         boundary_i,
    input logic       [NumClusters-1:0] commit_i,
    input table_req_t                   table_i
);

  logic                            reset_n;

  logic                            gold_ready;
  commit_rsp_t   [NumClusters-1:0] gold_commit;
  table_rsp_t                      gold_table;
  logic          [NumClusters-1:0] gold_valid;
  energy_write_t                   gold_write;

  logic                            gate_ready;
  commit_rsp_t   [NumClusters-1:0] gate_commit;
  table_rsp_t                      gate_table;
  logic          [NumClusters-1:0] gate_valid;
  energy_write_t                   gate_write;

  // ===========================================================================
  // Original and mutant on the same inputs and reset
  // ===========================================================================

  pmc_pwe_coef u_gold (
      .clk_i         (clk_i),
      .rst_ni        (reset_n),
      .record_valid_i(record_valid_i),
      .record_ready_o(gold_ready),
      .record_i      (record_i),
      .boundary_i    (boundary_i),
      .commit_i      (commit_i),
      .commit_o      (gold_commit),
      .table_i       (table_i),
      .table_o       (gold_table),
      .valid_o       (gold_valid),
      .energy_write_o(gold_write)
  );

  pmc_pwe_coef_mutant u_gate (
      .clk_i         (clk_i),
      .rst_ni        (reset_n),
      .record_valid_i(record_valid_i),
      .record_ready_o(gate_ready),
      .record_i      (record_i),
      .boundary_i    (boundary_i),
      .commit_i      (commit_i),
      .commit_o      (gate_commit),
      .table_i       (table_i),
      .table_o       (gate_table),
      .valid_o       (gate_valid),
      .energy_write_o(gate_write)
  );

  // ===========================================================================
  // Reset in the first cycle, free afterwards
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  assign reset_n = rst_ni && !first_q;

  // ===========================================================================
  // Coefficient RAM
  // ===========================================================================

  // The script cuts the read data of the original's RAM free and gives it to
  // both copies. That stands for two RAMs that power up alike and see the
  // same accesses, and the accesses are asserted equal here.
  always_comb begin
    `PWE_CONTROL_CHECK(u_gold.u_ram.enable_i == u_gate.u_ram.enable_i);
    if (u_gold.u_ram.enable_i) begin
      `PWE_CONTROL_CHECK(u_gold.u_ram.write_i == u_gate.u_ram.write_i);
      `PWE_CONTROL_CHECK(u_gold.u_ram.address_i == u_gate.u_ram.address_i);
      if (u_gold.u_ram.write_i) begin
        `PWE_CONTROL_CHECK(u_gold.u_ram.write_data_i == u_gate.u_ram.write_data_i);
      end
    end
  end

  // ===========================================================================
  // Lane products
  // ===========================================================================

`ifdef ENERGY
  // The energy script cuts the product flop of every lane free, so the
  // induction never has to show that two multipliers agree. A product is
  // assumed equal in both copies only when its operands were equal.
  for (genvar lane = 0; lane < LanesW; lane++) begin : g_product
    logic operands_equal_q = 1'b0;

    always_ff @(posedge clk_i) begin
      operands_equal_q <= u_gold.g_lane[lane].u_mac.coef_i == u_gate.g_lane[lane].u_mac.coef_i &&
          u_gold.g_lane[lane].u_mac.delta_i == u_gate.g_lane[lane].u_mac.delta_i;
    end

    always_comb begin
      if (operands_equal_q) begin
        assume (u_gold.g_lane[lane].u_mac.product_q == u_gate.g_lane[lane].u_mac.product_q);
      end
    end
  end
`endif

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // pmc_pwe_energy reads the core, parity and energy of a write only with its
  // valid bit, so they are compared only then. The mutant's lane sums differ
  // after a reset until the first product of a record loads them, and that
  // shows only in the energy of a cycle without a write.
  always_comb begin
    `PWE_CONTROL_CHECK(gold_ready == gate_ready);
    `PWE_CONTROL_CHECK(gold_commit == gate_commit);
    `PWE_CONTROL_CHECK(gold_table == gate_table);
    `PWE_CONTROL_CHECK(gold_valid == gate_valid);
    `PWE_CONTROL_CHECK(gold_write.valid == gate_write.valid);
`ifdef ENERGY
    if (gold_write.valid) begin
      assert (gold_write == gate_write);
    end
`endif
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

`ifdef ENERGY
  // a write after the lane sums of the two copies have differed
  logic sums_differed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (u_gold.g_lane[0].u_mac.sum_o != u_gate.g_lane[0].u_mac.sum_o) begin
      sums_differed_q <= 1'b1;
    end
  end

  always_comb begin
    cover (sums_differed_q && gold_write.valid && gold_write.energy != '0);
  end
`endif

endmodule
