// =============================================================================
// pmc_loop_thermal.sv : first-order thermal plant and sensor stream
// =============================================================================

module pmc_loop_thermal
  import pmc_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // settings, temperatures in 2^-16 degC, resistance U4.12 degC per W
  input  logic [31:0]                       ambient_i,
  input  logic [NumDomains-1:0][15:0]       resistance_i,
  input  logic [31:0]                       gain_i,

  // domain power of the interval that ended, 2^-32 W
  input  logic                              power_valid_i,
  input  logic [NumDomains-1:0][63:0]       power_i,

  // hot spot temperature per domain, 2^-16 degC
  output logic [NumDomains-1:0][31:0]       temp_o,

  // thermal stream
  output logic                              ths_tvalid_o,
  input  logic                              ths_tready_i,
  output logic [31:0]                       ths_tdata_o
);

  `include "pmc_assert.svh"

  // sensor j of a domain reads 0.25 degC x j below the hot spot
  localparam real SensorStepC = 0.25;

  real                   temp_q [NumDomains];
  logic [SensorIdxW-1:0] sensor_q;

  // ---- Temperature -----------------------------------------------------------
  // One zero-order-hold step per interval toward ambient + R x P, gain_i is
  // 1 - exp(-1 / tau) as U0.32

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < NumDomains; d++) temp_q[d] <= real'(ambient_i) / 65536.0;
    end else if (power_valid_i) begin
      for (int d = 0; d < NumDomains; d++) begin
        real settle;
        settle = real'(ambient_i) / 65536.0
                 + real'(resistance_i[d]) / 4096.0 * real'(power_i[d]) / 4294967296.0;
        temp_q[d] <= temp_q[d] + (settle - temp_q[d]) * real'(gain_i) / 4294967296.0;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NumDomains; d++) temp_o[d] = 32'($rtoi(temp_q[d] * 65536.0));
  end

  // ---- Sensor stream ---------------------------------------------------------
  // Round robin over the 144 sensors at the stream's full rate

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sensor_q <= '0;
    end else if (ths_tvalid_o && ths_tready_i) begin
      sensor_q <= sensor_q == SensorIdxW'(NumSensors - 1) ? '0 : sensor_q + 1'b1;
    end
  end

  always_comb begin
    real celsius;
    int  code;
    celsius = temp_q[sensor_q / SensorsPerDomain] - SensorStepC * real'(sensor_q % SensorsPerDomain);
    code    = int'(celsius * 8.0);
    if (code < 0) code = 0;
    if (code > 4095) code = 4095;
    ths_tvalid_o = rst_ni;
    ths_tdata_o  = {8'd0, sensor_q, 4'd0, 12'(code)};
  end

  `PMC_ASSERT(SensorInRange, sensor_q < SensorIdxW'(NumSensors))

endmodule
