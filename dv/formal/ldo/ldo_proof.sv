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
                                              5 * NumClusters * CountW + 1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input ldo_cluster_t [NumClusters-1:0]                  cfg_i,
    input logic         [   NumCores-1:0][LdoCmpW-1:0]     cmp_i,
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
  logic [4:0]       adds;
  logic [4:0][CountW-1:0] counts;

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
                        u_ldo.g_cluster[0].u_cluster.g_core[0].u_core.dropout_o};
  assign counts      = status[5*CountW:1];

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
  logic [4:0]            adds_q1;
  logic [4:0][CountW-1:0] counts_q1;
  logic                  clear_q1;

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
    counts_q1    <= counts;
    clear_q1     <= clear_i[0];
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
      ReferenceExact : assert (reset_q1 || vid_t'(state.trim) <= rail_low_q1 &&
                               vref[0] == rail_low_q1 - vid_t'(state.trim));

      if (!reset_q1) begin
        if (emergency_q1) begin
          EmergencyCount : assert (state.count == 8'd255 && state.mode == LdoBypass);
        end else if (state_q1.mode == LdoBypass) begin
          FromBypass : assert (state.count == 8'd255 && state.mode != LdoRamp);
        end else if (state_q1.mode == LdoRegulate && state.mode == LdoRegulate) begin
          RegulateStep : assert (state.count == state_q1.count ||
                                 state.count == state_q1.count + 8'd1 ||
                                 state.count == state_q1.count - 8'd1 ||
                                 state.count == state_q1.count + legs_t'(coarse_q1) ||
                                 state.count == state_q1.count - legs_t'(coarse_q1) ||
                                 state.count == floor_q1 || state.count == 8'd255);
        end else begin
          RampStep : assert (state.count == (ramp_sum[LegW] ? 8'd255 : ramp_sum[LegW-1:0]) &&
                             state.mode == ((state.count == 8'd255) ? LdoBypass : LdoRamp));
        end

        if (rail_fall_q1 != '0 && vid_t'(state_q1.trim) >= rail_fall_q1 && !lowered_q1) begin
          NoFallWithRail : assert (vref[0] >= vref_q1);
        end
      end
    end
  end

  // counts in the order lowered, raised, back-offs, transfers, dropout
  for (genvar i = 0; i < 5; i++) begin : g_count
    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q && !reset_q1) begin
        CountsAdd : assert (counts[i] == (clear_q1 ? CountW'(adds_q1[i]) :
                                          (adds_q1[i] && counts_q1[i] != '1) ?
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
      ClearWithAdd : cover (clear_q1 && adds_q1[4] && counts[4] == CountW'(1));
    end
  end

endmodule
