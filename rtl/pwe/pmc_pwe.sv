// =============================================================================
// pmc_pwe.sv : power estimator and interval time base
// =============================================================================

module pmc_pwe
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     enable_i,
    input cfg_pwe_t cfg_i,

    // records from pmc_evt
    input  logic    record_valid_i,
    output logic    record_ready_o,
    input  record_t record_i,

    input oppoint_t  [NumDomains-1:0] oppoint_i,
    input thermal_t                   thermal_i,
    input ldo_core_t [  NumCores-1:0] ldo_core_i,

    // tables and commits
    input  leak_table_t                   leak_table_i,
    input  logic                          leak_commit_i,
    output commit_rsp_t                   leak_commit_o,
    input  logic        [NumClusters-1:0] coef_commit_i,
    output commit_rsp_t [NumClusters-1:0] coef_commit_o,
    input  table_req_t                    table_i,
    output table_rsp_t                    table_o,

    output timebase_t   timebase_o,
    output estimate_t   estimate_o,
    output pwe_status_t status_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Time base
  // ===========================================================================

  timebase_t     timebase;
  interval_len_t len;
  recip_t        recip;
  factor_t       factor;

  pmc_pwe_timer u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .interval_len_i(cfg_i.interval_len),
      .tick_len_i    (cfg_i.tick_len),
      .thermal_len_i (cfg_i.thermal_len),
      .timebase_o    (timebase),
      .len_o         (len),
      .recip_o       (recip),
      .factor_o      (factor)
  );

  assign timebase_o = timebase;

  // ===========================================================================
  // Rate per interval
  // ===========================================================================

  interval_rate_t [1:0] rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
    end else if (timebase.boundary) begin
      rate_q[timebase.number[0]] <= '{len: len, recip: recip};
    end
  end

  // ===========================================================================
  // Leakage table
  // ===========================================================================

  leak_table_t leak_q;
  logic        leak_valid_q;
  logic        leak_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_valid_q <= 1'b0;
      leak_done_q  <= 1'b0;
    end else begin
      leak_done_q <= timebase.boundary && leak_commit_i;
      if (timebase.boundary && leak_commit_i) begin
        leak_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (timebase.boundary && leak_commit_i) begin
      leak_q <= leak_table_i;
    end
  end

  assign leak_commit_o.done    = leak_done_q;
  assign leak_commit_o.refused = 1'b0;
  assign leak_commit_o.failed  = 1'b0;

  // ===========================================================================
  // Coefficients and MAC lanes
  // ===========================================================================

  logic          [NumClusters-1:0] coef_valid;
  energy_write_t                   energy_write;

  pmc_pwe_coef u_coef (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_valid_i(record_valid_i),
      .record_ready_o(record_ready_o),
      .record_i      (record_i),
      .boundary_i    (timebase.boundary),
      .commit_i      (coef_commit_i),
      .commit_o      (coef_commit_o),
      .table_i       (table_i),
      .table_o       (table_o),
      .valid_o       (coef_valid),
      .energy_write_o(energy_write)
  );

  // ===========================================================================
  // Pass start, nine cycles after the boundary
  // ===========================================================================

  logic                               started_q;
  logic          [PassStartDelay-1:0] delay_q;
  interval_num_t                      pass_number_q;
  logic                               pass_tick_q;
  logic                               pass_start;
  logic                               point_start;

  // the first boundary after reset starts the mean of interval 0 but no pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      delay_q       <= '0;
      pass_number_q <= '0;
      pass_tick_q   <= 1'b0;
    end else begin
      delay_q <= {delay_q[PassStartDelay-2:0], timebase.boundary};
      if (point_start) begin
        started_q <= 1'b1;
      end
      if (timebase.boundary) begin
        pass_number_q <= timebase.number - interval_num_t'(1);
        pass_tick_q   <= timebase.tick;
      end
    end
  end

  assign point_start = delay_q[PassStartDelay-1];
  assign pass_start  = point_start && started_q;

  // ===========================================================================
  // Operating point per interval
  // ===========================================================================

  interval_point_t [NumDomains-1:0] point;

  pmc_pwe_point u_point (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .oppoint_i (oppoint_i),
      .boundary_i(timebase.boundary),
      .factor_i  (factor),
      .start_i   (point_start),
      .point_o   (point)
  );

  // ===========================================================================
  // Charged supply per core and interval
  // ===========================================================================

  core_charge_t [1:0][NumCores-1:0] charge_result;
  core_charge_t [NumCores-1:0]      pass_core;
  core_charge_t [NumCores-1:0]      run_core;
  logic         [NumCores-1:0]      pass_regulating;
  logic                             charge_busy;

  pmc_pwe_charge u_charge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ldo_core_i(ldo_core_i),
      .boundary_i(timebase.boundary),
      .factor_i  (factor),
      .result_o  (charge_result),
      .busy_o    (charge_busy)
  );

  // the pass sums interval m while the run takes interval m+1
  assign pass_core = charge_result[pass_number_q[0]];
  assign run_core  = charge_result[!pass_number_q[0]];

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      pass_regulating[k] = pass_core[k].regulating;
    end
  end

  // ===========================================================================
  // Core energies and domain pass
  // ===========================================================================

  cluster_energy_t [NumClusters-1:0]            cluster_sum;
  core_energy_t    [   NumCores-1:0]            core_energy;
  interval_num_t                                summed_number;
  logic            [ NumDomains-1:0][TempW-1:0] temp;

  pmc_pwe_energy u_energy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (energy_write),
      .fill_i      (pass_start),
      .parity_i    (pass_number_q[0]),
      .regulating_i(pass_regulating),
      .sum_o       (cluster_sum),
      .energy_o    (core_energy)
  );

  assign temp = thermal_i.temp;

  pmc_pwe_pass u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (pass_start),
      .run_i       (point_start),
      .number_i    (pass_number_q),
      .tick_i      (pass_tick_q),
      .enable_i    (enable_i),
      .sum_i       (cluster_sum),
      .energy_i    (core_energy),
      .pass_core_i (pass_core),
      .run_core_i  (run_core),
      .point_i     (point),
      .rate_i      (rate_q[pass_number_q[0]]),
      .temp_i      (temp),
      .uncore_dyn_i(cfg_i.uncore_dyn),
      .axis_i      (cfg_i.leak_axis),
      .scale_i     (cfg_i.leak_scale),
      .leak_table_i(leak_q),
      .leak_valid_i(leak_valid_q),
      .estimate_o  (estimate_o),
      .number_o    (summed_number)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign status_o.interval_len = len;
  assign status_o.number       = summed_number;
  assign status_o.domain_valid = {leak_valid_q, coef_valid};

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(PassOncePerInterval, !(pass_start && delay_q[PassStartDelay-2:0] != '0))
  `PMC_ASSERT(RecordForCollectedInterval,
              !energy_write.valid || !pass_start || energy_write.parity != pass_number_q[0])
  `PMC_ASSERT(MeansAheadOfRun, !point_start || charge_busy)
  `PMC_ASSERT_KNOWN(BoundaryKnown, timebase.boundary)
  `PMC_ASSERT_KNOWN(RecordReadyKnown, record_ready_o)

  logic unused_thermal;
  assign unused_thermal = ^{thermal_i.period, thermal_i.hot, thermal_i.predicted, thermal_i.hottest};

endmodule
