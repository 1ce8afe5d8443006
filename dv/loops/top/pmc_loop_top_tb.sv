// =============================================================================
// pmc_loop_top_tb.sv : pmc_top closed on the plant and handshake models
// =============================================================================

module pmc_loop_top_tb
  import pmc_pkg::*;
#(
  // limiter and estimator words, then the grant and SEQ_STATE of every domain
  parameter int unsigned NumSamples = 8 + 2 * NumDomains
) (
  /*verilator public_flat_rw_on*/
  // resets, the plant and models keep their state across a controller reset
  input  logic                                  rst_ni,
  input  logic                                  plant_rst_ni,
  output logic                                  clk_o,

  // test commands and samples
  input  logic                                  host_req_i,
  input  logic                                  host_write_i,
  input  logic [15:0]                           host_addr_i,
  input  logic [31:0]                           host_wdata_i,
  output logic                                  host_done_o,
  output logic [31:0]                           host_rdata_o,
  output logic                                  host_error_o,
  input  logic [NumSamples-1:0][15:0]           sample_addr_i,
  output logic [NumSamples-1:0][31:0]           sample_o,
  output logic                                  sample_done_o,
  output logic [31:0]                           sample_misses_o,

  // workload
  input  logic [NumClusters-1:0][15:0]          level_i,
  input  logic [15:0]                           cluster_noise_i,
  input  logic [15:0]                           core_noise_i,
  input  logic [63:0]                           seed_i,
  input  logic [15:0]                           hint_full_i,

  // power law
  input  logic [NumEvents-1:0][15:0]            rate_i,
  input  logic [NumEvents-1:0][CoefW-1:0]       coef_i,
  input  logic [UncoreDynW-1:0]                 uncore_dyn_i,
  input  logic [LeakEntries-1:0][LeakW-1:0]     leak_i,
  input  logic [NumDomains-1:0][GainW-1:0]      leak_scale_i,
  input  logic [31:0]                           leak_axis_i,

  // thermal plant
  input  logic [31:0]                           ambient_i,
  input  logic [NumDomains-1:0][15:0]           resistance_i,
  input  logic [31:0]                           thermal_gain_i,

  // regulator and clock generator
  input  logic [15:0]                           step_cycles_i,
  input  logic [15:0]                           settle_cycles_i,
  input  logic [VidW-1:0]                       initial_vid_i,
  input  logic [15:0]                           divider_delay_i,
  input  logic [DivW-1:0]                       initial_divider_i,

  // margin model
  input  logic [NumClusters-1:0][PstateEntries-1:0][VidW-1:0] table_vid_i,
  input  logic [NumClusters-1:0][PstateEntries-1:0][DivW-1:0] table_divider_i,
  input  logic [NumClusters-1:0][7:0]           margin_i,
  input  logic [7:0]                            margin_base_i,
  input  logic [7:0]                            margin_slope_i,
  input  logic [7:0]                            margin_noise_i,

  // cores on their LDOs, leg conductance 2^-16 S, extra margin per core in quarter steps
  input  logic                                  ldo_plant_i,
  input  logic [31:0]                           ldo_leg_i,
  input  logic [CoresPerCluster-1:0][7:0]       core_spread_i,

  // emergency threshold as programmed, and the boost rule expected of the controller
  input  logic [7:0]                            emergency_code_i,
  input  logic                                  boost_count_i,
  input  logic [2:0]                            boost_window_i,
  input  logic [3:0]                            boost_threshold_i,

  // plant state
  output logic                                  power_valid_o,
  output logic [NumDomains-1:0][63:0]           power_o,
  output logic [IntervalNumW-1:0]               power_number_o,
  output logic [31:0]                           interval_count_o,
  output logic [31:0]                           overruns_o,
  output logic [NumDomains-1:0][31:0]           temp_o,
  output logic [NumRails-1:0][VidW-1:0]         vid_o,
  output logic [NumDomains-1:0][DivW-1:0]       divider_o,
  output logic [31:0]                           regulator_violations_o,
  output logic [31:0]                           rail_requests_o,
  output logic [31:0]                           divider_requests_o,
  output logic                                  interval_strobe_o,
  output logic                                  irq_o,
  output logic                                  crit_trip_o,

  // emergencies and expected boosts by cluster
  output logic [NumClusters-1:0][31:0]          emergencies_o,
  output logic [NumClusters-1:0][31:0]          emergency_cycles_o,
  output logic [NumClusters-1:0][31:0]          boosts_expected_o,

  // charged supply less the plant's supply of regulating core cycles, in
  // 1/16 VID, and their count, by the comparator zone of the cycle (0 to 4)
  // and for cycles charged at the rail (5)
  output logic [5:0][63:0]                      charge_excess_o,
  output logic [5:0][63:0]                      charge_cycles_o
  /*verilator public_off*/
);

  `include "pmc_assert.svh"

  // samples are read after the tick pass of the interval has started
  localparam int unsigned SampleDelay = 72;

  // ---- Clock -----------------------------------------------------------------------

  logic clk = 1'b0;
  always #1250ps clk = ~clk;
  assign clk_o = clk;

  // ---- Wires -----------------------------------------------------------------------

  logic                                psel, penable, pwrite, pready, pslverr;
  logic [15:0]                         paddr;
  logic [31:0]                         pwdata, prdata;
  logic [3:0]                          pstrb;
  logic [IntervalNumW-1:0]             interval_number;
  logic                                tlm_tvalid, tlm_tready, tlm_tlast;
  logic [63:0]                         tlm_tdata;
  logic [CoreIdxW-1:0]                 tlm_tid;
  logic [IntervalNumW-1:0]             tlm_tuser;
  logic                                ths_tvalid, ths_tready;
  logic [31:0]                         ths_tdata;
  logic [NumMonitors-1:0][MonCodeW-1:0] mon_code;
  logic [NumClusters-1:0][SkipW-1:0]   skip_ratio;
  logic [NumCores-1:0][ThrottleW-1:0]  throttle;
  logic [NumDomains-1:0]               div_req, div_ack;
  logic [NumDomains-1:0][DivW-1:0]     div_value, div_ack_value;
  logic                                vr_req_valid, vr_req_ready, vr_ack_valid;
  logic [RailW-1:0]                    vr_req_rail, vr_ack_rail;
  logic [VidW-1:0]                     vr_req_vid;
  logic [TagW-1:0]                     vr_req_tag, vr_ack_tag;
  logic [15:0]                         sample_timer_q;
  logic                                sample;
  logic [NumCores-1:0][LdoCmpW-1:0]    ldo_cmp;
  // one socket, so the exchange stays idle
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                sbx_tx_tvalid, sbx_rx_tready;
  logic [63:0]                         sbx_tx_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumCores-1:0][LegW-1:0]       ldo_legs;
  logic [NumCores-1:0][VidW-1:0]       ldo_vref;
  logic [NumCores-1:0][15:0]           core_supply;
  logic [NumCores-1:0][31:0]           activity;
  logic [47:0]                         core_energy;
  logic [NumCores-1:0][HintW-1:0]      hint;
  logic [4:0][NumCores-1:0][HintW-1:0] hint_history_q;
  logic [NumClusters-1:0]              emergency_q;

  // ---- Controller ------------------------------------------------------------------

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
    .irq_o             (irq_o),
    .interval_strobe_o (interval_strobe_o),
    .interval_number_o (interval_number),
    .tlm_tvalid_i      (tlm_tvalid),
    .tlm_tready_o      (tlm_tready),
    .tlm_tdata_i       (tlm_tdata),
    .tlm_tlast_i       (tlm_tlast),
    .tlm_tid_i         (tlm_tid),
    .tlm_tuser_i       (tlm_tuser),
    .ths_tvalid_i      (ths_tvalid),
    .ths_tready_o      (ths_tready),
    .ths_tdata_i       (ths_tdata),
    .mon_code_i        (mon_code),
    .issue_hint_i      (hint),
    .skip_ratio_o      (skip_ratio),
    .throttle_o        (throttle),
    .div_req_o         (div_req),
    .div_value_o       (div_value),
    .div_ack_i         (div_ack),
    .div_ack_value_i   (div_ack_value),
    .vr_req_valid_o    (vr_req_valid),
    .vr_req_ready_i    (vr_req_ready),
    .vr_req_rail_o     (vr_req_rail),
    .vr_req_vid_o      (vr_req_vid),
    .vr_req_tag_o      (vr_req_tag),
    .vr_ack_valid_i    (vr_ack_valid),
    .vr_ack_rail_i     (vr_ack_rail),
    .vr_ack_tag_i      (vr_ack_tag),
    .vr_alert_i        (1'b0),
    .crit_trip_o       (crit_trip_o),
    .ldo_cmp_i         (ldo_cmp),
    .ldo_legs_o        (ldo_legs),
    .ldo_vref_o        (ldo_vref),
    .sbx_tx_tvalid_o   (sbx_tx_tvalid),
    .sbx_tx_tready_i   (1'b1),
    .sbx_tx_tdata_o    (sbx_tx_tdata),
    .sbx_rx_tvalid_i   (1'b0),
    .sbx_rx_tready_o   (sbx_rx_tready),
    .sbx_rx_tdata_i    ('0),
    .sbx_socket_i      (2'd0),
    .sbx_count_i       (3'd1)
  );

  // ---- Register access -------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_timer_q <= '0;
    end else if (interval_strobe_o) begin
      sample_timer_q <= 16'(SampleDelay);
    end else if (sample_timer_q != 0) begin
      sample_timer_q <= sample_timer_q - 1'b1;
    end
  end

  assign sample = sample_timer_q == 16'd1;

  pmc_loop_apb #(
    .NumSamples (NumSamples)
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
    .sample_i        (sample),
    .sample_addr_i   (sample_addr_i),
    .sample_o        (sample_o),
    .sample_done_o   (sample_done_o),
    .sample_misses_o (sample_misses_o),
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

  // ---- Plants ----------------------------------------------------------------------

  pmc_loop_activity u_activity (
    .clk_i            (clk),
    .rst_ni           (plant_rst_ni),
    .strobe_i         (interval_strobe_o),
    .number_i         (interval_number),
    .divider_i        (divider_o),
    .vid_i            (vid_o),
    .skip_i           (skip_ratio),
    .throttle_i       (throttle),
    .temp_i           (temp_o),
    .ldo_i            (ldo_plant_i),
    .supply_i         (core_supply),
    .level_i          (level_i),
    .cluster_noise_i  (cluster_noise_i),
    .core_noise_i     (core_noise_i),
    .seed_i           (seed_i),
    .hint_full_i      (hint_full_i),
    .rate_i           (rate_i),
    .coef_i           (coef_i),
    .uncore_dyn_i     (uncore_dyn_i),
    .leak_i           (leak_i),
    .leak_scale_i     (leak_scale_i),
    .leak_axis_i      (leak_axis_i),
    .tlm_tvalid_o     (tlm_tvalid),
    .tlm_tready_i     (tlm_tready),
    .tlm_tdata_o      (tlm_tdata),
    .tlm_tlast_o      (tlm_tlast),
    .tlm_tid_o        (tlm_tid),
    .tlm_tuser_o      (tlm_tuser),
    .power_valid_o    (power_valid_o),
    .power_o          (power_o),
    .power_number_o   (power_number_o),
    .interval_count_o (interval_count_o),
    .overruns_o       (overruns_o),
    .hint_o           (hint),
    .activity_o       (activity)
  );

  // energy per core cycle at one volt squared, U32.16 in 2^-40 J
  always_comb begin
    core_energy = '0;
    for (int e = 0; e < NumEvents; e++) core_energy += 48'(rate_i[e]) * 48'(coef_i[e]) * 48'd2;
  end

  pmc_loop_ldo u_ldo (
    .clk_i      (clk),
    .rst_ni     (plant_rst_ni),
    .enable_i   (ldo_plant_i),
    .vid_i      (vid_o),
    .legs_i     (ldo_legs),
    .vref_i     (ldo_vref),
    .divider_i  (divider_o),
    .skip_i     (skip_ratio),
    .throttle_i (throttle),
    .activity_i (activity),
    .energy_i   (core_energy),
    .leg_i      (ldo_leg_i),
    .cmp_o      (ldo_cmp),
    .supply_o   (core_supply)
  );

  pmc_loop_thermal u_thermal (
    .clk_i         (clk),
    .rst_ni        (plant_rst_ni),
    .ambient_i     (ambient_i),
    .resistance_i  (resistance_i),
    .gain_i        (thermal_gain_i),
    .power_valid_i (power_valid_o),
    .power_i       (power_o),
    .temp_o        (temp_o),
    .ths_tvalid_o  (ths_tvalid),
    .ths_tready_i  (ths_tready),
    .ths_tdata_o   (ths_tdata)
  );

  // ---- Handshake models ------------------------------------------------------------

  pmc_loop_regulator u_regulator (
    .clk_i           (clk),
    .rst_ni          (plant_rst_ni),
    .step_cycles_i   (step_cycles_i),
    .settle_cycles_i (settle_cycles_i),
    .initial_vid_i   (initial_vid_i),
    .req_valid_i     (vr_req_valid),
    .req_ready_o     (vr_req_ready),
    .req_rail_i      (vr_req_rail),
    .req_vid_i       (vr_req_vid),
    .req_tag_i       (vr_req_tag),
    .ack_valid_o     (vr_ack_valid),
    .ack_rail_o      (vr_ack_rail),
    .ack_tag_o       (vr_ack_tag),
    .vid_o           (vid_o),
    .violations_o    (regulator_violations_o)
  );

  pmc_loop_margin u_margin (
    .clk_i           (clk),
    .rst_ni          (plant_rst_ni),
    .divider_i       (divider_o),
    .supply_i        (core_supply),
    .spread_i        (core_spread_i),
    .table_vid_i     (table_vid_i),
    .table_divider_i (table_divider_i),
    .margin_i        (margin_i),
    .base_i          (margin_base_i),
    .slope_i         (margin_slope_i),
    .noise_mask_i    (margin_noise_i),
    .code_o          (mon_code)
  );

  pmc_loop_clock_gen u_clock_gen (
    .clk_i             (clk),
    .rst_ni            (plant_rst_ni),
    .delay_i           (divider_delay_i),
    .initial_divider_i (initial_divider_i),
    .div_req_i         (div_req),
    .div_value_i       (div_value),
    .div_ack_o         (div_ack),
    .div_ack_value_o   (div_ack_value),
    .divider_o         (divider_o)
  );

  // ---- Request counts --------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_requests_o    <= '0;
      divider_requests_o <= '0;
    end else begin
      if (vr_req_valid && vr_req_ready) rail_requests_o <= rail_requests_o + 1;
      divider_requests_o <= divider_requests_o + 32'($countones(div_req));
    end
  end

  // ---- Emergencies and boosts ----------------------------------------------------
  // An emergency is counted at the first cycle in which a monitor of the
  // cluster reads at or below the threshold after a cycle in which none did.
  // A core is expected to boost in cycle t when its pin of cycle t-1 is at
  // least the threshold above its pin of cycle t-1-window.

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      emergency_q        <= '0;
      emergencies_o      <= '0;
      emergency_cycles_o <= '0;
      hint_history_q     <= '0;
      boosts_expected_o  <= '0;
    end else begin
      hint_history_q <= {hint_history_q[3:0], hint};
      for (int c = 0; c < NumClusters; c++) begin
        logic low;
        int   boosts;
        low = 1'b0;
        for (int m = c * NumMonitors / NumClusters; m < (c + 1) * NumMonitors / NumClusters; m++) begin
          if (mon_code[m] <= emergency_code_i) low = 1'b1;
        end
        emergency_q[c] <= low;
        if (low) emergency_cycles_o[c] <= emergency_cycles_o[c] + 1;
        if (low && !emergency_q[c]) emergencies_o[c] <= emergencies_o[c] + 1;

        boosts = 0;
        for (int k = c * CoresPerCluster; k < (c + 1) * CoresPerCluster; k++) begin
          if (int'(hint_history_q[0][k]) - int'(hint_history_q[boost_window_i][k]) >= int'(boost_threshold_i)) begin
            boosts++;
          end
        end
        if (boost_count_i) boosts_expected_o[c] <= boosts_expected_o[c] + 32'(boosts);
      end
    end
  end

  // ---- Charged supply against the plant -------------------------------------------
  // The charge that pmc_top hands its estimator in cycle t+1 describes cycle
  // t, whose comparator code the pin held in cycle t-1 and whose supply is
  // the plant's supply register in cycle t.

  logic [NumCores-1:0][15:0]         supply_q1;
  logic [NumCores-1:0][LdoCmpW-1:0]  cmp_q1, cmp_q2;
  logic [NumCores-1:0]               regulating_q1;
  logic [NumRails-1:0][VidW-1:0]     rail_q1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      supply_q1       <= '0;
      cmp_q1          <= '0;
      cmp_q2          <= '0;
      regulating_q1   <= '0;
      rail_q1         <= '0;
      charge_excess_o <= '0;
      charge_cycles_o <= '0;
    end else begin
      supply_q1     <= core_supply;
      cmp_q1        <= ldo_cmp;
      cmp_q2        <= cmp_q1;
      rail_q1       <= vid_o;
      for (int k = 0; k < NumCores; k++) regulating_q1[k] <= u_top.ldo_core[k].regulating;
      begin
        logic [5:0][63:0] excess, cycles;
        excess = charge_excess_o;
        cycles = charge_cycles_o;
        for (int k = 0; k < NumCores; k++) begin
          int kind;
          if (ldo_plant_i && regulating_q1[k]) begin
            unique case (cmp_q2[k])
              4'b0000: kind = 0;
              4'b0001: kind = 1;
              4'b0011: kind = 2;
              4'b0111: kind = 3;
              default: kind = 4;
            endcase
            if (u_top.ldo_core[k].charge >= rail_q1[k / CoresPerCluster]) kind = 5;
            excess[kind] = excess[kind]
                           + 64'(signed'(32'(u_top.ldo_core[k].charge) * 16 - 32'(supply_q1[k])));
            cycles[kind] = cycles[kind] + 1;
          end
        end
        charge_excess_o <= excess;
        charge_cycles_o <= cycles;
      end
    end
  end

  `PMC_ASSERT_CLK(RecordsInTime, overruns_o == 0, clk, plant_rst_ni)

endmodule
