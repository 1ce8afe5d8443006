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

    input oppoint_t [NumDomains-1:0] oppoint_i,
    input thermal_t                  thermal_i,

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

  pmc_pwe_timer u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .interval_len_i(cfg_i.interval_len),
      .tick_len_i    (cfg_i.tick_len),
      .thermal_len_i (cfg_i.thermal_len),
      .timebase_o    (timebase),
      .len_o         (len),
      .recip_o       (recip)
  );

  assign timebase_o = timebase;

  // ===========================================================================
  // Operating point and rate per interval
  // ===========================================================================

  interval_point_t [NumDomains-1:0]                 track_q;
  logic            [NumDomains-1:0]                 unknown_q;
  interval_point_t [NumDomains-1:0]                 track_next;
  logic            [NumDomains-1:0]                 unknown_next;
  interval_point_t [           1:0][NumDomains-1:0] point_q;
  interval_rate_t  [           1:0]                 rate_q;
  logic                                             parity;

  assign parity = timebase.number[0];

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      track_next[d].vsq  = oppoint_i[d].vsq_high > track_q[d].vsq ? oppoint_i[d].vsq_high :
          track_q[d].vsq;
      track_next[d].vid  = oppoint_i[d].vid_high > track_q[d].vid ? oppoint_i[d].vid_high :
          track_q[d].vid;
      track_next[d].vinv = oppoint_i[d].vinv_low > track_q[d].vinv ? oppoint_i[d].vinv_low :
          track_q[d].vinv;
      unknown_next[d] = unknown_q[d] || !oppoint_i[d].known;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q   <= '0;
      unknown_q <= '0;
      point_q   <= '0;
      rate_q    <= '0;
    end else if (timebase.boundary) begin
      track_q   <= '0;
      unknown_q <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        point_q[parity][d] <= unknown_next[d] ?
        '{vsq: VsqUnknown, vid: VidUnknown, vinv: VinvUnknown}
        : track_next[d];
      end
      rate_q[parity] <= '{len: len, recip: recip};
    end else begin
      track_q   <= track_next;
      unknown_q <= unknown_next;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      delay_q       <= '0;
      pass_number_q <= '0;
      pass_tick_q   <= 1'b0;
    end else begin
      delay_q <= {delay_q[PassStartDelay-2:0], timebase.boundary && started_q};
      if (timebase.boundary) begin
        started_q     <= 1'b1;
        pass_number_q <= timebase.number - interval_num_t'(1);
        pass_tick_q   <= timebase.tick;
      end
    end
  end

  assign pass_start = delay_q[PassStartDelay-1];

  // ===========================================================================
  // Core energies and domain pass
  // ===========================================================================

  cluster_energy_t [NumClusters-1:0]            cluster_sum;
  interval_num_t                                summed_number;
  logic            [ NumDomains-1:0][TempW-1:0] temp;

  pmc_pwe_energy u_energy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .write_i (energy_write),
      .fill_i  (pass_start),
      .parity_i(pass_number_q[0]),
      .sum_o   (cluster_sum)
  );

  assign temp = thermal_i.temp;

  pmc_pwe_pass u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (pass_start),
      .number_i    (pass_number_q),
      .tick_i      (pass_tick_q),
      .enable_i    (enable_i),
      .sum_i       (cluster_sum),
      .point_i     (point_q[pass_number_q[0]]),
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
  `PMC_ASSERT_KNOWN(BoundaryKnown, timebase.boundary)
  `PMC_ASSERT_KNOWN(RecordReadyKnown, record_ready_o)

  logic unused_thermal;
  assign unused_thermal = ^{thermal_i.period, thermal_i.hot, thermal_i.predicted, thermal_i.hottest};

endmodule
