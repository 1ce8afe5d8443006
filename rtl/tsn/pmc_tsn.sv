// =============================================================================
// pmc_tsn.sv : thermal sensing, hot set and critical trip
// =============================================================================

`include "pmc_assert.svh"

module pmc_tsn
  import pmc_pkg::*;
#(
    // The parameters shadow the package counts on purpose, so that a layout
    // can build the unit at reduced size. The ports keep their full width.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumSensors = pmc_pkg::NumSensors,
    parameter int unsigned NumDomains = pmc_pkg::NumDomains
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        ths_tvalid_i,
    output logic        ths_tready_o,
    input  logic [31:0] ths_tdata_i,

    input  timebase_t  timebase_i,
    input  cfg_tsn_t   cfg_i,
    input  table_req_t table_i,
    output table_rsp_t table_o,
    input  logic       clear_i,

    output thermal_t    thermal_o,
    output tsn_status_t status_o,
    output logic        crit_trip_o
);

  localparam int unsigned SensorLsb = 16;
  localparam int unsigned IndexW = $clog2(NumSensors);

  localparam temp_t TempMin = temp_t'(-(2 ** (TempW - 1)));
  localparam status_count_t CountMax = '1;

  // ===========================================================================
  // Record intake
  // ===========================================================================

  // Ready on every second cycle keeps the history RAM port free for the
  // write-back of the record two slots earlier.
  logic                  odd_q;
  logic                  accept;
  logic [SensorIdxW-1:0] accept_sensor;

  logic                  s1_valid_q;
  logic                  s1_bad_q;
  logic [    IndexW-1:0] s1_sensor_q;
  logic [  RawTempW-1:0] s1_raw_q;

  assign ths_tready_o  = rst_ni && !odd_q;
  assign accept        = ths_tvalid_i && ths_tready_o;
  assign accept_sensor = ths_tdata_i[SensorLsb+:SensorIdxW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q      <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_bad_q   <= 1'b0;
    end else begin
      odd_q      <= !odd_q;
      s1_valid_q <= accept && (accept_sensor < SensorIdxW'(NumSensors));
      s1_bad_q   <= accept && (accept_sensor >= SensorIdxW'(NumSensors));
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_sensor_q <= accept_sensor[IndexW-1:0];
      s1_raw_q    <= ths_tdata_i[RawTempW-1:0];
    end
  end

  // ===========================================================================
  // Bad index count
  // ===========================================================================

  status_count_t bad_index_q;
  logic          bad_index_event_q;
  status_count_t bad_index_base;

  assign bad_index_base = clear_i ? '0 : bad_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_index_q       <= '0;
      bad_index_event_q <= 1'b0;
    end else begin
      bad_index_event_q <= s1_bad_q;
      if (s1_bad_q && bad_index_base != CountMax) begin
        bad_index_q <= bad_index_base + 1'b1;
      end else begin
        bad_index_q <= bad_index_base;
      end
    end
  end

  // ===========================================================================
  // Calibration and filter
  // ===========================================================================

  logic  [ GainW-1:0] gain;
  temp_t              offset;
  logic               filtered_valid;
  logic  [IndexW-1:0] filtered_sensor;
  temp_t              filtered;

  pmc_tsn_cal #(
      .NumSensors(NumSensors)
  ) u_cal (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .table_i (table_i),
      .table_o (table_o),
      .select_i(s1_valid_q),
      .sensor_i(s1_sensor_q),
      .gain_o  (gain),
      .offset_o(offset)
  );

  pmc_tsn_filter #(
      .NumSensors(NumSensors)
  ) u_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (s1_valid_q),
      .sensor_i         (s1_sensor_q),
      .raw_i            (s1_raw_q),
      .gain_i           (gain),
      .offset_i         (offset),
      .filtered_valid_o (filtered_valid),
      .filtered_sensor_o(filtered_sensor),
      .filtered_o       (filtered)
  );

  // ===========================================================================
  // Latest filtered value per sensor
  // ===========================================================================

  temp_t                  latest_q   [NumSensors];
  logic  [NumSensors-1:0] reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSensors; s++) begin
        latest_q[s] <= TempMin;
      end
      reported_q <= '0;
    end else if (filtered_valid) begin
      latest_q[filtered_sensor]   <= filtered;
      reported_q[filtered_sensor] <= 1'b1;
    end
  end

  // ===========================================================================
  // Domain maxima
  // ===========================================================================

  temp_t                  domain_max      [NumDomains];
  logic  [NumDomains-1:0] domain_reported;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    temp_t                        domain_latest  [SensorsPerDomain];
    logic  [SensorsPerDomain-1:0] domain_sensors;

    // sensors past the count of a reduced unit never report
    for (genvar i = 0; i < SensorsPerDomain; i++) begin : gen_sensor
      if (SensorsPerDomain * d + i < NumSensors) begin : gen_present
        assign domain_latest[i]  = latest_q[SensorsPerDomain*d+i];
        assign domain_sensors[i] = reported_q[SensorsPerDomain*d+i];
      end else begin : gen_absent
        assign domain_latest[i]  = TempMin;
        assign domain_sensors[i] = 1'b0;
      end
    end

    pmc_tsn_domain_max u_max (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .filtered_i(domain_latest),
        .reported_i(domain_sensors),
        .max_o     (domain_max[d]),
        .reported_o(domain_reported[d])
    );
  end

  // ===========================================================================
  // Critical trip
  // ===========================================================================

  logic [NumDomains-1:0] critical_hit;
  logic                  trip_q;
  logic                  critical_event_q;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      critical_hit[d] = domain_reported[d] && (domain_max[d] >= cfg_i.critical);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q           <= 1'b0;
      critical_event_q <= 1'b0;
    end else begin
      trip_q           <= trip_q || (|critical_hit);
      critical_event_q <= !trip_q && (|critical_hit);
    end
  end

  assign crit_trip_o = trip_q;

  // ===========================================================================
  // Thermal period
  // ===========================================================================

  logic hot_event;

  pmc_tsn_period #(
      .NumDomains(NumDomains)
  ) u_period (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .boundary_i       (timebase_i.boundary && timebase_i.thermal),
      .cfg_i            (cfg_i),
      .domain_max_i     (domain_max),
      .domain_reported_i(domain_reported),
      .thermal_o        (thermal_o),
      .hot_event_o      (hot_event)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  assign status_o.bad_index       = bad_index_q;
  assign status_o.critical        = trip_q;
  assign status_o.bad_index_event = bad_index_event_q;
  assign status_o.critical_event  = critical_event_q;
  assign status_o.hot_event       = hot_event;

  logic unused_inputs;

  assign unused_inputs = ^{ths_tdata_i[31:SensorLsb+SensorIdxW],
                           ths_tdata_i[SensorLsb-1:RawTempW],
                           timebase_i.tick,
                           timebase_i.number};

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [NumSensors-1:0] latest_consistent;

  always_comb begin
    for (int s = 0; s < NumSensors; s++) begin
      latest_consistent[s] = reported_q[s] || latest_q[s] == TempMin;
    end
  end

  if (NumDomains < 1 || NumDomains > pmc_pkg::NumDomains || NumSensors < 2 ||
      NumSensors > SensorsPerDomain * NumDomains) begin : gen_size_check
    $error("pmc_tsn: %0d sensors in %0d domains is not a valid size", NumSensors, NumDomains);
  end

  `PMC_ASSERT(UnreportedAtMinimum, &latest_consistent)
  `PMC_ASSERT_SEQ(CriticalTripHolds, crit_trip_o |=> crit_trip_o)
  `PMC_ASSERT_SEQ(ReadyEveryOtherCycle, ths_tready_o |=> !ths_tready_o)
  `PMC_ASSERT(CriticalEventOnRise, !critical_event_q || trip_q)
  `PMC_ASSERT(OneStageKind, !(s1_valid_q && s1_bad_q))

endmodule
