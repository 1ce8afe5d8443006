// =============================================================================
// pmc_tsn_filter.sv : sensor calibration, history and moving average
// =============================================================================

`include "pmc_assert.svh"

module pmc_tsn_filter
  import pmc_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumSensors = pmc_pkg::NumSensors,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW     = $clog2(NumSensors)
) (
    input logic clk_i,
    input logic rst_ni,

    // record in its first stage, calibration one stage later
    input logic                 valid_i,
    input logic  [  IndexW-1:0] sensor_i,
    input logic  [RawTempW-1:0] raw_i,
    input logic  [   GainW-1:0] gain_i,
    input temp_t                offset_i,

    // filtered value, written to the latest-value flops this cycle
    output logic               filtered_valid_o,
    output logic  [IndexW-1:0] filtered_sensor_o,
    output temp_t              filtered_o
);

  localparam int unsigned Samples = 8;
  localparam int unsigned SampleW = 16;
  localparam int unsigned RowW = Samples * SampleW;
  localparam int unsigned RamWords = 256;
  localparam int unsigned AddressW = $clog2(RamWords);
  localparam int unsigned ProductW = RawTempW + GainW;
  localparam int unsigned ScaledW = ProductW - GainFracBits;
  localparam int unsigned SumW = ScaledW + 2;
  localparam int unsigned QuadW = TempW + 2;
  localparam int unsigned TotalW = TempW + 3;

  localparam logic [ProductW-1:0] ProductHalf = ProductW'(1) << (GainFracBits - 1);
  localparam logic signed [SumW-1:0] TempHigh = SumW'(2 ** (TempW - 1) - 1);
  localparam logic signed [SumW-1:0] TempLow = -SumW'(2 ** (TempW - 1));
  localparam logic signed [TotalW-1:0] MeanHalf = TotalW'(4);

  typedef logic [Samples-1:0][SampleW-1:0] row_t;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  logic                                      s2_valid_q;
  logic        [    IndexW-1:0]              s2_sensor_q;
  logic        [  RawTempW-1:0]              s2_raw_q;

  logic                                      s3_valid_q;
  logic        [    IndexW-1:0]              s3_sensor_q;
  logic        [  ProductW-1:0]              s3_product_q;
  temp_t                                     s3_offset_q;
  row_t                                      s3_row_q;

  logic                                      s4_valid_q;
  logic        [    IndexW-1:0]              s4_sensor_q;
  temp_t                                     s4_sample_q;
  logic                                      s4_fill_q;
  logic        [   Samples-2:0][SampleW-1:0] s4_row_q;

  logic                                      s5_valid_q;
  logic        [    IndexW-1:0]              s5_sensor_q;
  row_t                                      s5_row_q;

  logic                                      s6_valid_q;
  logic        [    IndexW-1:0]              s6_sensor_q;
  logic signed [     QuadW-1:0]              s6_low_q;
  logic signed [     QuadW-1:0]              s6_high_q;

  logic        [NumSensors-1:0]              history_valid_q;

  // ===========================================================================
  // History RAM
  // ===========================================================================

  // Records are accepted on even cycles only, so reads (first stage) fall on
  // odd cycles and write-backs (fourth stage) on even ones.
  logic                                      ram_enable;
  logic        [  AddressW-1:0]              ram_address;
  row_t                                      ram_read_data;
  row_t                                      ram_write_data;

  assign ram_enable  = valid_i || s4_valid_q;
  assign ram_address = s4_valid_q ? AddressW'(s4_sensor_q) : AddressW'(sensor_i);

  pmc_ram_sp #(
      .Words(RamWords),
      .Bits (RowW)
  ) u_history (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (s4_valid_q),
      .address_i   (ram_address),
      .write_data_i(ram_write_data),
      .read_data_o (ram_read_data)
  );

  // ===========================================================================
  // Stage 2: gain product, row capture
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= valid_i;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s2_sensor_q <= sensor_i;
      s2_raw_q    <= raw_i;
    end
    if (s2_valid_q) begin
      s3_sensor_q  <= s2_sensor_q;
      s3_product_q <= s2_raw_q * gain_i;
      s3_offset_q  <= offset_i;
      s3_row_q     <= ram_read_data;
    end
  end

  // ===========================================================================
  // Stage 3: rounding, offset, saturation, forwarding
  // ===========================================================================

  logic        [ScaledW-1:0] scaled;
  logic signed [   SumW-1:0] offset_sum;
  temp_t                     sample;
  logic                      forward;
  row_t                      history;
  logic        [SampleW-1:0] unused_oldest;

  assign scaled     = ScaledW'((s3_product_q + ProductHalf) >> GainFracBits);
  assign offset_sum = $signed({2'b00, scaled}) + SumW'(s3_offset_q);

  always_comb begin
    if (offset_sum > TempHigh) begin
      sample = TempW'(TempHigh);
    end else if (offset_sum < TempLow) begin
      sample = TempW'(TempLow);
    end else begin
      sample = TempW'(offset_sum);
    end
  end

  // The row of the previous slot is written back only in this cycle, so the
  // RAM read of a second record of the same sensor is stale.
  assign forward       = s5_valid_q && (s5_sensor_q == s3_sensor_q);
  assign history       = forward ? s5_row_q : s3_row_q;
  assign unused_oldest = history[Samples-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_sensor_q <= s3_sensor_q;
      s4_sample_q <= sample;
      s4_fill_q   <= !history_valid_q[s3_sensor_q];
      s4_row_q    <= history[Samples-2:0];
    end
  end

  // ===========================================================================
  // Stage 4: shift in and write back
  // ===========================================================================

  logic [SampleW-1:0] sample_word;

  assign sample_word = SampleW'(s4_sample_q);

  always_comb begin
    if (s4_fill_q) begin
      ram_write_data = {Samples{sample_word}};
    end else begin
      ram_write_data = {s4_row_q, sample_word};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
      s5_valid_q      <= 1'b0;
    end else begin
      if (s4_valid_q) begin
        history_valid_q[s4_sensor_q] <= 1'b1;
      end
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_sensor_q <= s4_sensor_q;
      s5_row_q    <= ram_write_data;
    end
  end

  // ===========================================================================
  // Stage 5: partial sums
  // ===========================================================================

  logic signed [QuadW-1:0] low_sum;
  logic signed [QuadW-1:0] high_sum;

  always_comb begin
    low_sum  = '0;
    high_sum = '0;
    for (int i = 0; i < Samples / 2; i++) begin
      low_sum += QuadW'($signed(s5_row_q[i][TempW-1:0]));
      high_sum += QuadW'($signed(s5_row_q[i+Samples/2][TempW-1:0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      s6_sensor_q <= s5_sensor_q;
      s6_low_q    <= low_sum;
      s6_high_q   <= high_sum;
    end
  end

  // ===========================================================================
  // Stage 6: rounded mean
  // ===========================================================================

  logic signed [TotalW-1:0] total;
  temp_t                    mean;

  assign total             = TotalW'(s6_low_q) + TotalW'(s6_high_q) + MeanHalf;
  assign mean              = TempW'(total >>> 3);

  assign filtered_valid_o  = s6_valid_q;
  assign filtered_sensor_o = s6_sensor_q;
  assign filtered_o        = mean;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(RamPortFree, !(valid_i && s4_valid_q))
  `PMC_ASSERT(SensorInRange, !valid_i || 32'(sensor_i) < NumSensors)
  `PMC_ASSERT(
      SampleSignExtended,
      !s4_valid_q || ram_write_data[0][SampleW-1:TempW] == {(SampleW - TempW) {ram_write_data[0][TempW-1]}})

endmodule
