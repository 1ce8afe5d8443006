// =============================================================================
// ldo_proof.sv : proof harness for the LDO control of one core
// =============================================================================

module ldo_proof
  import pmc_pkg::*;
#(
    parameter  int unsigned NumClusters     = 1,
    parameter  int unsigned CoresPerCluster = 1,
    localparam int unsigned NumCores        = NumClusters * CoresPerCluster,
    localparam int unsigned NumMonitors     = NumCores * MonitorsPerCore,
    localparam int unsigned CountW          = 32,
    localparam int unsigned StatusW         = NumCores * $bits(ldo_core_status_t) +
                                              6 * NumClusters * CountW + 1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input ldo_cluster_t [NumClusters-1:0]                  cfg_i,
    input logic         [   NumCores-1:0][LdoCmpW-1:0]     cmp_i,
    input logic         [   NumCores-1:0][  HintW-1:0]     hint_i,
    input mon_code_t    [   NumCores-1:0]                  core_min_i,
    input logic         [NumMonitors-1:0]                  warning_i,
    input logic         [   NumCores-1:0]                  emergency_now_i,
    input vtr_window_t  [NumClusters-1:0]                  window_i,
    input oppoint_t     [NumClusters-1:0]                  oppoint_i,
    input logic         [NumClusters-1:0]                  hold_i,
    input logic         [   NumCores-1:0]                  fault_clear_i,
    input logic         [NumClusters-1:0]                  clear_i
);

  logic      [   NumCores-1:0][LegW-1:0] legs;
  logic      [   NumCores-1:0][VidW-1:0] vref;
  logic      [NumClusters-1:0]           transfer_ok;
  logic      [NumClusters-1:0]           bypass;
  ldo_core_t [   NumCores-1:0]           core;
  logic      [    StatusW-1:0]           status;

  pmc_ldo #(
      .NumClusters    (NumClusters),
      .CoresPerCluster(CoresPerCluster)
  ) u_ldo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .cmp_i          (cmp_i),
      .hint_i         (hint_i),
      .core_min_i     (core_min_i),
      .warning_i      (warning_i),
      .emergency_now_i(emergency_now_i),
      .window_i       (window_i),
      .oppoint_i      (oppoint_i),
      .hold_i         (hold_i),
      .fault_clear_i  (fault_clear_i),
      .clear_i        (clear_i),
      .legs_o         (legs),
      .vref_o         (vref),
      .transfer_ok_o  (transfer_ok),
      .bypass_o       (bypass),
      .core_o         (core),
      .status_o       (status)
  );

  // ===========================================================================
  // Reset once at the start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ===========================================================================
  // Settings within the register rules
  // ===========================================================================

  logic      enable_q1;
  ldo_trim_t limit_q1;

  always_ff @(posedge clk_i) begin
    enable_q1 <= cfg_i[0].enable;
    limit_q1  <= cfg_i[0].limit;
  end

  always_comb begin
    assume (cfg_i[0].lower <= cfg_i[0].upper);
    assume (cfg_i[0].coarse != '0);
    assume (cfg_i[0].ramp != '0);
    assume (cfg_i[0].boost_window >= 3'd1 && cfg_i[0].boost_window <= 3'd4);
    assume (cfg_i[0].boost_threshold != '0);
    // an LDO_LIMIT write is refused unless ENABLE is 0
    if (!first_q && cfg_i[0].limit != limit_q1) begin
      assume (!enable_q1 && !cfg_i[0].enable);
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  ldo_core_status_t state;
  legs_t            floor_copy;
  legs_t            ramp_copy;
  logic [LdoCoarseW-1:0] coarse_copy;
  vid_t             rail_fall;
  logic             lowered;
  logic             enabled;
  logic [5:0]       adds;
  logic [5:0][CountW-1:0] counts;
  logic             boost;
  logic [BoostHoldW-1:0] hold;
  ldo_cmp_t         cmp_flop;

  assign state       = status[StatusW-1-:$bits(ldo_core_status_t)];
  assign floor_copy  = u_ldo.g_cluster[0].u_cluster.floor_q;
  assign ramp_copy   = u_ldo.g_cluster[0].u_cluster.ramp_q;
  assign coarse_copy = u_ldo.g_cluster[0].u_cluster.coarse_q;
  assign rail_fall   = u_ldo.g_cluster[0].u_cluster.rail_fall;
  assign lowered     = u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.lowered_o;
  assign enabled     = u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.enabled;
  assign adds        = {u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.lowered_o,
                        u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.raised_o,
                        u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.backoff_o,
                        window_i[0].transfer,
                        u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.dropout_o,
                        u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.boost_o};
  assign counts      = status[6*CountW:1];
  assign boost       = u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.boost;
  assign hold        = u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.hold_q;
  assign cmp_flop    = u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.cmp_q;

  ldo_core_status_t      state_q1;
  legs_t                 floor_q1;
  legs_t                 ramp_q1;
  logic [LdoCoarseW-1:0] coarse_q1;
  vid_t                  rail_low_q1;
  vid_t                  rail_fall_q1;
  vid_t                  vref_q1;
  logic                  emergency_q1;
  logic                  lowered_q1;
  logic                  enabled_q1;
  logic                  reset_q1;
  logic [5:0]            adds_q1;
  logic [5:0]            adds_q2;
  logic [5:0][CountW-1:0] counts_q1;
  logic                  clear_q1;
  logic                  clear_q2;
  logic                  boost_q1;
  logic [BoostHoldW-1:0] hold_q1;
  logic [BoostHoldW-1:0] hold_q2;
  logic [BoostHoldW-1:0] hold_setting_q1;
  ldo_cmp_t              cmp_flop_q1;
  logic                  boosted_q1;

  always_ff @(posedge clk_i) begin
    state_q1     <= state;
    floor_q1     <= floor_copy;
    ramp_q1      <= ramp_copy;
    coarse_q1    <= coarse_copy;
    rail_low_q1  <= oppoint_i[0].vid_low;
    rail_fall_q1 <= rail_fall;
    vref_q1      <= vref[0];
    emergency_q1 <= emergency_now_i[0];
    lowered_q1   <= lowered;
    enabled_q1   <= enabled;
    reset_q1     <= !rst_ni;
    adds_q1      <= adds;
    adds_q2      <= reset_q1 ? '0 : adds_q1;
    counts_q1    <= counts;
    clear_q1     <= clear_i[0];
    clear_q2     <= reset_q1 ? 1'b0 : clear_q1;
    boost_q1     <= boost;
    hold_q1      <= hold;
    hold_q2      <= hold_q1;
    hold_setting_q1 <= cfg_i[0].boost_hold;
    cmp_flop_q1  <= cmp_flop;
    boosted_q1   <= first_q ? 1'b0 : (boosted_q1 || boost);
  end

  // hints of the four cycles before, cleared by the reset like the unit's
  hint_t [4:1] past_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_q <= '0;
    end else begin
      past_q <= {past_q[3:1], hint_i[0]};
    end
  end

  hint_t                   past;
  logic signed [HintW+1:0] rise;
  logic                    boost_expected;

  assign past           = past_q[cfg_i[0].boost_window];
  assign rise           = $signed({2'b00, hint_i[0]}) - $signed({2'b00, past});
  assign boost_expected = cfg_i[0].boost_enable && enabled &&
                          rise >= $signed({2'b00, cfg_i[0].boost_threshold});

  // charged supply of the cycle before
  logic signed [VidW+1:0] zone_top;
  logic                   at_rail;
  vid_t                   charge_expected;

  always_comb begin
    unique case (cmp_flop_q1)
      4'b0000: zone_top = $signed({2'b00, vref_q1}) - 10'sd4;
      4'b0001: zone_top = $signed({2'b00, vref_q1}) - 10'sd1;
      4'b0011: zone_top = $signed({2'b00, vref_q1});
      default: zone_top = $signed({2'b00, vref_q1}) + 10'sd4;
    endcase
    at_rail = state_q1.mode != LdoRegulate || boost_q1 || hold_q1 != '0 ||
              (state_q1.count == 8'd255 && !(cmp_flop_q1 inside {4'b0011, 4'b0111, 4'b1111})) ||
              !(cmp_flop_q1 inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}) ||
              cmp_flop_q1 == 4'b1111 || (state_q1.count == floor_q1 && cmp_flop_q1 == 4'b0111);
    if (at_rail || zone_top > $signed({2'b00, rail_low_q1})) begin
      charge_expected = rail_low_q1;
    end else if (zone_top < 0) begin
      charge_expected = '0;
    end else begin
      charge_expected = vid_t'(zone_top);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [LegW:0] ramp_sum;

  assign ramp_sum = {1'b0, state_q1.count} + {1'b0, ramp_q1};

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      OutputsFollowState : assert (legs[0] == state.count && core[0].vid == vref[0] &&
                                   core[0].regulating == (state.mode == LdoRegulate) &&
                                   bypass[0] == (state.mode == LdoBypass));
      BypassCount : assert (state.mode != LdoBypass || state.count == 8'd255);
      RegulateCount : assert (state.mode != LdoRegulate ||
                              (state.trim != '0 && (reset_q1 || state.count >= floor_q1)));
      TrimLimit : assert (state.trim <= limit_q1 && (enabled_q1 || reset_q1 || state.trim == '0));
      BoostExact : assert (boost == boost_expected);
      HoldOnlyInRegulate : assert (hold == '0 || state.mode == LdoRegulate);
      ReferenceExact : assert (reset_q1 || vid_t'(state.trim) <= rail_low_q1 &&
                               vref[0] == rail_low_q1 - vid_t'(state.trim));

      if (!reset_q1) begin
        if (emergency_q1) begin
          EmergencyCount : assert (state.count == 8'd255 && state.mode == LdoBypass);
        end else if (state_q1.mode == LdoBypass) begin
          FromBypass : assert (state.count == 8'd255 && state.mode != LdoRamp);
        end else if (state_q1.mode == LdoRegulate && state.mode == LdoRegulate &&
                     (boost_q1 || hold_q1 != '0)) begin
          BoostOrHoldAt255 : assert (state.count == 8'd255);
        end else if (state_q1.mode == LdoRegulate && state.mode == LdoRegulate) begin
          RegulateStep : assert (state.count == state_q1.count ||
                                 state.count == state_q1.count + 8'd1 ||
                                 state.count == state_q1.count - 8'd1 ||
                                 state.count == state_q1.count + legs_t'(coarse_q1) ||
                                 state.count == state_q1.count - legs_t'(coarse_q1) ||
                                 state.count == floor_q1 || state.count == 8'd255);
        end else if (boost_q1) begin
          BoostEndsRamp : assert (state.count == 8'd255 && state.mode == LdoBypass);
        end else begin
          RampStep : assert (state.count == (ramp_sum[LegW] ? 8'd255 : ramp_sum[LegW-1:0]) &&
                             state.mode == ((state.count == 8'd255) ? LdoBypass : LdoRamp));
        end

        if (boost_q1 && !emergency_q1) begin
          BoostTo255 : assert (state.count == 8'd255 &&
                               (state.mode != LdoRegulate || hold == hold_setting_q1));
        end

        HoldRule : assert (hold == ((emergency_q1 || state.mode != LdoRegulate) ? '0 :
                                    boost_q1 ? hold_setting_q1 :
                                    (hold_q1 != '0) ? hold_q1 - 1'b1 : '0));
        ChargeExact : assert (core[0].charge == charge_expected);

        if (rail_fall_q1 != '0 && vid_t'(state_q1.trim) >= rail_fall_q1 && !lowered_q1) begin
          NoFallWithRail : assert (vref[0] >= vref_q1);
        end
      end
    end
  end

  // counts in the order lowered, raised, back-offs, transfers, dropout, boosts,
  // each taking the events and the clear of two cycles before, and none that
  // came in the reset cycle
  for (genvar i = 0; i < 6; i++) begin : g_count
    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q && !reset_q1) begin
        CountsAdd : assert (counts[i] == (clear_q2 ? CountW'(adds_q2[i]) :
                                          (adds_q2[i] && counts_q1[i] != '1) ?
                                          counts_q1[i] + 1'b1 : counts_q1[i]));
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q && !reset_q1) begin
      RegulateBelowTop : cover (state.mode == LdoRegulate && state.count < 8'd200);
      RegulateAtFloor : cover (state_q1.mode == LdoRegulate && state.mode == LdoRegulate &&
                               state.count == floor_q1 && state_q1.count != floor_q1);
      EmergencyFromRegulate : cover (emergency_q1 && state_q1.mode == LdoRegulate &&
                                     state_q1.count < 8'd255);
      RampUp : cover (state_q1.mode == LdoRamp && state.mode == LdoRamp);
      RailFallHeld : cover (rail_fall_q1 != '0 && state_q1.trim != '0 && state.mode == LdoRegulate &&
                            vref[0] == vref_q1);
      ClearWithAdd : cover (clear_q2 && adds_q2[5] && counts[5] == CountW'(1));
      BoostFromRegulate : cover (boost_q1 && state_q1.mode == LdoRegulate && state_q1.count < 8'd200 &&
                                 state.count == 8'd255);
      HoldResumes : cover (boosted_q1 && hold_q2 == 8'd1 && hold_q1 == '0 && state_q1.mode == LdoRegulate &&
                           state.mode == LdoRegulate && state.count != 8'd255);
      BoostDuringRamp : cover (boost_q1 && state_q1.mode == LdoRamp && state.mode == LdoBypass);
    end
  end

endmodule
