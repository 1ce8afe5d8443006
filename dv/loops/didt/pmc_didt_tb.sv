// =============================================================================
// pmc_didt_tb.sv : pmc_top closed on the cluster rail plant
// =============================================================================

module pmc_didt_tb
  import pmc_pkg::*;
#(
  parameter int unsigned HintLead = 4
) (
  /*verilator public_flat_rw_on*/
  input  logic                                   rst_ni,
  input  logic                                   plant_rst_ni,
  output logic                                   clk_o,

  // test commands
  input  logic                                   host_req_i,
  input  logic                                   host_write_i,
  input  logic [15:0]                            host_addr_i,
  input  logic [31:0]                            host_wdata_i,
  output logic                                   host_done_o,
  output logic [31:0]                            host_rdata_o,
  output logic                                   host_error_o,

  // workload and plant set-up
  input  logic [NumCores-1:0][HintW-1:0]         hint_i,
  input  logic [15:0]                            resonance_cycles_i,
  input  logic                                   measure_i,
  input  logic [MonCodeW-1:0]                    emergency_code_i,
  input  logic [31:0]                            settle_cycles_i,

  // figures
  output logic [NumClusters-1:0][31:0]           lowest_uv_o,
  output logic [NumClusters-1:0][MonCodeW-1:0]   lowest_code_o,
  output logic [NumClusters-1:0][31:0]           emergency_cycles_o,
  output logic [31:0]                            emergency_any_o,
  output logic [NumClusters-1:0][31:0]           wanted_o,
  output logic [NumClusters-1:0][31:0]           withheld_o,
  output logic [NumClusters-1:0][ThrottleW-1:0]  rise_throttle_o,
  output logic [NumClusters-1:0][SkipW-1:0]      rise_skip_o,
  output logic [NumClusters-1:0]                 rise_seen_o,
  output logic [NumClusters-1:0][31:0]           rise_cycle_o,
  output logic [NumClusters-1:0][31:0]           crossings_o,
  output logic [NumClusters-1:0][31:0]           first_crossing_o,
  output logic [NumClusters-1:0][31:0]           late_crossings_o,
  output logic [NumClusters-1:0][31:0]           issue_rise_o,
  output logic [NumClusters-1:0][SkipW-1:0]      skip_ratio_o,
  output logic [NumCores-1:0][ThrottleW-1:0]     throttle_o
  /*verilator public_off*/
);

  `include "pmc_assert.svh"

  // ---- Clock -------------------------------------------------------------------

  logic clk = 1'b0;
  always #1250ps clk = ~clk;
  assign clk_o = clk;

  // ---- Wires -------------------------------------------------------------------

  logic                                 psel, penable, pwrite, pready, pslverr;
  logic [15:0]                          paddr;
  logic [31:0]                          pwdata, prdata;
  logic [3:0]                           pstrb;
  logic [NumMonitors-1:0][MonCodeW-1:0] mon_code;
  logic [NumCores-1:0][HintW-1:0]       hint_q;
  logic                                 vr_req_valid;
  logic [NumDomains-1:0]                div_req;

  // cores drive their hints from flops
  always_ff @(posedge clk or negedge plant_rst_ni) begin
    if (!plant_rst_ni) begin
      hint_q <= '0;
    end else begin
      hint_q <= hint_i;
    end
  end

  // ---- Controller --------------------------------------------------------------
  // Telemetry, sensors and the capping loop stay idle. The droop path and the
  // predictor do not depend on CTRL.ENABLE.

  pmc_top u_top (
    .clk_i             (clk),
    .rst_ni            (rst_ni),
    .psel_i            (psel),
    .penable_i         (penable),
    .paddr_i           (paddr[pmc_reg_pkg::AddrW-1:0]),
    .pwrite_i          (pwrite),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (3'b000),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .irq_o             (),
    .interval_strobe_o (),
    .interval_number_o (),
    .tlm_tvalid_i      (1'b0),
    .tlm_tready_o      (),
    .tlm_tdata_i       ('0),
    .tlm_tlast_i       (1'b0),
    .tlm_tid_i         ('0),
    .tlm_tuser_i       ('0),
    .ths_tvalid_i      (1'b0),
    .ths_tready_o      (),
    .ths_tdata_i       ('0),
    .mon_code_i        (mon_code),
    .issue_hint_i      (hint_q),
    .skip_ratio_o      (skip_ratio_o),
    .throttle_o        (throttle_o),
    .div_req_o         (div_req),
    .div_value_o       (),
    .div_ack_i         ('0),
    .div_ack_value_i   ('0),
    .vr_req_valid_o    (vr_req_valid),
    .vr_req_ready_i    (1'b1),
    .vr_req_rail_o     (),
    .vr_req_vid_o      (),
    .vr_req_tag_o      (),
    .vr_ack_valid_i    (1'b0),
    .vr_ack_rail_i     ('0),
    .vr_ack_tag_i      ('0),
    .vr_alert_i        (1'b0),
    .crit_trip_o       (),
    .sbx_tx_tvalid_o   (),
    .sbx_tx_tready_i   (1'b1),
    .sbx_tx_tdata_o    (),
    .sbx_rx_tvalid_i   (1'b0),
    .sbx_rx_tready_o   (),
    .sbx_rx_tdata_i    ('0),
    .sbx_socket_i      (2'd0),
    .sbx_count_i       (3'd1)
  );

  // ---- Register access ---------------------------------------------------------

  pmc_loop_apb #(
    .NumSamples (1)
  ) u_apb (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .host_req_i      (host_req_i),
    .host_write_i    (host_write_i),
    .host_addr_i     (host_addr_i),
    .host_wdata_i    (host_wdata_i),
    .host_done_o     (host_done_o),
    .host_rdata_o    (host_rdata_o),
    .host_error_o    (host_error_o),
    .sample_i        (1'b0),
    .sample_addr_i   ('0),
    .sample_o        (),
    .sample_done_o   (),
    .sample_misses_o (),
    .psel_o          (psel),
    .penable_o       (penable),
    .paddr_o         (paddr),
    .pwrite_o        (pwrite),
    .pwdata_o        (pwdata),
    .pstrb_o         (pstrb),
    .pready_i        (pready),
    .prdata_i        (prdata),
    .pslverr_i       (pslverr)
  );

  // ---- Plant -------------------------------------------------------------------

  pmc_didt_plant #(
    .HintLead (HintLead)
  ) u_plant (
    .clk_i              (clk),
    .rst_ni             (plant_rst_ni),
    .resonance_cycles_i (resonance_cycles_i),
    .hint_i             (hint_q),
    .skip_i             (skip_ratio_o),
    .throttle_i         (throttle_o),
    .mon_code_o         (mon_code),
    .measure_i          (measure_i),
    .emergency_code_i   (emergency_code_i),
    .settle_cycles_i    (settle_cycles_i),
    .lowest_uv_o        (lowest_uv_o),
    .lowest_code_o      (lowest_code_o),
    .emergency_cycles_o (emergency_cycles_o),
    .emergency_any_o    (emergency_any_o),
    .wanted_o           (wanted_o),
    .withheld_o         (withheld_o),
    .rise_throttle_o    (rise_throttle_o),
    .rise_skip_o        (rise_skip_o),
    .rise_seen_o        (rise_seen_o),
    .rise_cycle_o       (rise_cycle_o),
    .crossings_o        (crossings_o),
    .first_crossing_o   (first_crossing_o),
    .late_crossings_o   (late_crossings_o),
    .issue_rise_o       (issue_rise_o)
  );

  // the capping loop is never enabled here, so nothing may reach the regulator
  // or the dividers
  `PMC_ASSERT_CLK(CappingQuiet, !vr_req_valid && div_req == '0, clk, rst_ni)

endmodule
