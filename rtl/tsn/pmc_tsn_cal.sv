// =============================================================================
// pmc_tsn_cal.sv : sensor calibration flops and table access
// =============================================================================

`include "pmc_assert.svh"

module pmc_tsn_cal
  import pmc_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumSensors = pmc_pkg::NumSensors,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW     = $clog2(NumSensors)
) (
    input logic clk_i,
    input logic rst_ni,

    input  table_req_t table_i,
    output table_rsp_t table_o,

    input  logic               select_i,
    input  logic  [IndexW-1:0] sensor_i,
    output logic  [ GainW-1:0] gain_o,
    output temp_t              offset_o
);

  localparam logic [GainW-1:0] GainUnity = GainW'(1) << GainFracBits;

  localparam int unsigned OffsetLsb = 16;

  // ===========================================================================
  // Calibration flops
  // ===========================================================================

  logic  [ GainW-1:0] gain_q      [NumSensors];
  temp_t              offset_q    [NumSensors];

  logic               ready_q;
  data_t              read_data_q;

  logic               request;
  logic               in_range;
  logic  [IndexW-1:0] word;

  assign request  = table_i.valid && !ready_q;
  assign in_range = table_i.address < TableAddrW'(NumSensors);
  assign word     = table_i.address[IndexW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSensors; s++) begin
        gain_q[s]   <= GainUnity;
        offset_q[s] <= '0;
      end
    end else if (request && table_i.write && in_range) begin
      gain_q[word]   <= table_i.write_data[GainW-1:0];
      offset_q[word] <= table_i.write_data[OffsetLsb+:TempW];
    end
  end

  // ===========================================================================
  // Table bus answer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      read_data_q <= '0;
    end else begin
      ready_q <= request;
      if (request) begin
        read_data_q <= '0;
        if (in_range) begin
          read_data_q[GainW-1:0]        <= gain_q[word];
          read_data_q[OffsetLsb+:TempW] <= offset_q[word];
        end
      end
    end
  end

  assign table_o.ready     = ready_q;
  assign table_o.read_data = read_data_q;

  // ===========================================================================
  // Selection for the record pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_o   <= GainUnity;
      offset_o <= '0;
    end else if (select_i) begin
      gain_o   <= gain_q[sensor_i];
      offset_o <= offset_q[sensor_i];
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(SelectInRange, !select_i || 32'(sensor_i) < NumSensors)
  `PMC_ASSERT_SEQ(AnswerOnce, table_o.ready |=> !table_o.ready)

  // table bus answer bound of one cycle
  `PMC_ASSERT_SEQ(TableAnsweredInTime, table_i.valid && !table_o.ready |=> table_o.ready)

endmodule
