// =============================================================================
// pmc_ldo_cluster.sv : LDO cores, window copy and counts of one cluster
// =============================================================================

module pmc_ldo_cluster
  import pmc_pkg::MonitorsPerCore;
  import pmc_pkg::HoldoffW;
  import pmc_pkg::LdoCoarseW;
  import pmc_pkg::hint_t;
  import pmc_pkg::mon_code_t;
  import pmc_pkg::vid_t;
  import pmc_pkg::ldo_cmp_t;
  import pmc_pkg::legs_t;
  import pmc_pkg::ldo_trim_t;
  import pmc_pkg::LdoBypass;
  import pmc_pkg::ldo_core_t;
  import pmc_pkg::ldo_core_status_t;
  import pmc_pkg::ldo_cluster_t;
  import pmc_pkg::vtr_window_t;
#(
    parameter  int unsigned CoresPerCluster = pmc_pkg::CoresPerCluster,
    localparam int unsigned NumMonitors     = CoresPerCluster * MonitorsPerCore,
    localparam int unsigned CountW          = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input ldo_cluster_t                              cfg_i,
    input ldo_cmp_t         [CoresPerCluster-1:0]    cmp_i,
    input hint_t            [CoresPerCluster-1:0]    hint_i,
    input mon_code_t        [CoresPerCluster-1:0]    core_min_i,
    input logic             [    NumMonitors-1:0]    warning_i,
    input logic             [CoresPerCluster-1:0]    emergency_now_i,
    input vtr_window_t                               window_i,
    input vid_t                                      rail_low_i,
    input logic                                      hold_i,
    input logic             [CoresPerCluster-1:0]    fault_clear_i,
    input logic                                      clear_i,

    output legs_t            [CoresPerCluster-1:0] legs_o,
    output vid_t             [CoresPerCluster-1:0] vref_o,
    output logic                                   transfer_ok_o,
    output logic                                   bypass_o,
    output ldo_core_t        [CoresPerCluster-1:0] core_o,
    output ldo_core_status_t [CoresPerCluster-1:0] core_status_o,
    output logic             [         CountW-1:0] lowered_o,
    output logic             [         CountW-1:0] raised_o,
    output logic             [         CountW-1:0] backoffs_o,
    output logic             [         CountW-1:0] transfers_o,
    output logic             [         CountW-1:0] dropout_o,
    output logic             [         CountW-1:0] boosts_o,
    output logic                                   fault_set_o
);

  `include "pmc_assert.svh"

  localparam int unsigned AddW = $clog2(CoresPerCluster + 1);

  typedef logic [CountW-1:0]   count_t;
  typedef logic [AddW-1:0]     add_t;
  typedef logic [HoldoffW-1:0] holdoff_t;

  // reset values of LDO_TARGET and LDO_LOOP
  localparam mon_code_t                 LowerReset   = 8'd0;
  localparam mon_code_t                 UpperReset   = 8'd255;
  localparam logic [LdoCoarseW-1:0]     CoarseReset  = 4'd4;
  localparam legs_t                     RampReset    = 8'd8;
  localparam legs_t                     FloorReset   = 8'd32;
  localparam holdoff_t                  HoldoffReset = 8'd4;

  // ===========================================================================
  // Window copy and rail low end
  // ===========================================================================

  mon_code_t             lower_q;
  mon_code_t             upper_q;
  logic [LdoCoarseW-1:0] coarse_q;
  legs_t                 ramp_q;
  legs_t                 floor_q;
  holdoff_t              holdoff_q;
  vid_t                  rail_low_q;
  vid_t                  rail_fall;
  vid_t                  rail_top;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_q   <= LowerReset;
      upper_q   <= UpperReset;
      coarse_q  <= CoarseReset;
      ramp_q    <= RampReset;
      floor_q   <= FloorReset;
      holdoff_q <= HoldoffReset;
    end else if (window_i.restart) begin
      lower_q   <= cfg_i.lower;
      upper_q   <= cfg_i.upper;
      coarse_q  <= cfg_i.coarse;
      ramp_q    <= cfg_i.ramp;
      floor_q   <= cfg_i.floor;
      holdoff_q <= cfg_i.holdoff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_low_q <= '0;
    end else begin
      rail_low_q <= rail_low_i;
    end
  end

  assign rail_fall = (rail_low_q > rail_low_i) ? rail_low_q - rail_low_i : '0;
  assign rail_top  = (rail_low_q > rail_low_i) ? rail_low_q : rail_low_i;

  // ===========================================================================
  // Cores
  // ===========================================================================

  logic [CoresPerCluster-1:0] transfer_ok;
  logic [CoresPerCluster-1:0] bypass_next;
  logic [CoresPerCluster-1:0] regulating;
  logic [CoresPerCluster-1:0] lowered;
  logic [CoresPerCluster-1:0] raised;
  logic [CoresPerCluster-1:0] backoff;
  logic [CoresPerCluster-1:0] dropout;
  logic [CoresPerCluster-1:0] boost;
  logic [CoresPerCluster-1:0] fault_set;

  for (genvar j = 0; j < CoresPerCluster; j++) begin : g_core
    pmc_ldo_core u_core (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .selected_i       (cfg_i.enable && cfg_i.mask[j]),
        .limit_i          (cfg_i.limit),
        .lower_i          (lower_q),
        .upper_i          (upper_q),
        .coarse_i         (coarse_q),
        .ramp_i           (ramp_q),
        .floor_i          (floor_q),
        .holdoff_i        (holdoff_q),
        .boost_enable_i   (cfg_i.boost_enable),
        .boost_window_i   (cfg_i.boost_window),
        .boost_threshold_i(cfg_i.boost_threshold),
        .boost_hold_i     (cfg_i.boost_hold),
        .cmp_i            (cmp_i[j]),
        .hint_i           (hint_i[j]),
        .core_min_i       (core_min_i[j]),
        .warning_i        (warning_i[j*MonitorsPerCore+:MonitorsPerCore]),
        .emergency_now_i  (emergency_now_i[j]),
        .window_restart_i (window_i.restart),
        .window_take_i    (window_i.take),
        .window_last_i    (window_i.last),
        .rail_lowered_i   (window_i.lower),
        .rail_low_i       (rail_low_i),
        .rail_fall_i      (rail_fall),
        .rail_top_i       (rail_top),
        .hold_i           (hold_i),
        .fault_clear_i    (fault_clear_i[j]),
        .count_o          (core_status_o[j].count),
        .vref_o           (core_o[j].vid),
        .charge_o         (core_o[j].charge),
        .mode_o           (core_status_o[j].mode),
        .trim_o           (core_status_o[j].trim),
        .fault_o          (core_status_o[j].fault),
        .regulating_o     (regulating[j]),
        .bypass_next_o    (bypass_next[j]),
        .transfer_ok_o    (transfer_ok[j]),
        .lowered_o        (lowered[j]),
        .raised_o         (raised[j]),
        .backoff_o        (backoff[j]),
        .dropout_o        (dropout[j]),
        .boost_o          (boost[j]),
        .fault_set_o      (fault_set[j])
    );

    assign legs_o[j]            = core_status_o[j].count;
    assign vref_o[j]            = core_o[j].vid;
    assign core_o[j].regulating = regulating[j];
  end

  assign transfer_ok_o = cfg_i.enable && (&transfer_ok);
  assign fault_set_o   = |fault_set;

  logic bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b1;
    end else begin
      bypass_q <= &bypass_next;
    end
  end

  assign bypass_o = bypass_q;

  // ===========================================================================
  // Counts
  // ===========================================================================

  function automatic add_t ones(logic [CoresPerCluster-1:0] bits);
    add_t total = '0;
    for (int j = 0; j < CoresPerCluster; j++) begin
      total += add_t'(bits[j]);
    end
    return total;
  endfunction

  // Only the low bits take the addition. The high part is incremented beside
  // it from the flops and picked by the carry, so the staged additions drive a
  // short adder and a select instead of the full carry chain. The additions
  // of a clear cycle count after the clear.
  function automatic count_t counted(count_t count, add_t add, logic clear);
    logic [AddW:0]        low;
    logic [CountW-AddW-1:0] high;
    high = count[CountW-1:AddW];
    low  = {1'b0, count[AddW-1:0]} + {1'b0, add};
    if (clear) begin
      return count_t'(add);
    end else if (!low[AddW]) begin
      return {high, low[AddW-1:0]};
    end else if (&high) begin
      return '1;
    end
    return {high + 1'b1, low[AddW-1:0]};
  endfunction

  // The additions and the clear are registered ahead of the counts, because
  // window_i and emergency_now_i arrive late and the core decision, the sum
  // and the count's adder do not fit behind them. A count shows the events
  // of cycle t in cycle t+2.
  add_t lowered_add_d;
  add_t raised_add_d;
  add_t backoffs_add_d;
  logic transfers_add_d;
  logic dropout_add_d;
  add_t boosts_add_d;

  add_t lowered_add_q;
  add_t raised_add_q;
  add_t backoffs_add_q;
  logic transfers_add_q;
  logic dropout_add_q;
  add_t boosts_add_q;
  logic clear_q;

  assign lowered_add_d   = ones(lowered);
  assign raised_add_d    = ones(raised);
  assign backoffs_add_d  = ones(backoff);
  assign transfers_add_d = window_i.transfer;
  assign dropout_add_d   = |dropout;
  assign boosts_add_d    = ones(boost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lowered_add_q   <= '0;
      raised_add_q    <= '0;
      backoffs_add_q  <= '0;
      transfers_add_q <= 1'b0;
      dropout_add_q   <= 1'b0;
      boosts_add_q    <= '0;
      clear_q         <= 1'b0;
    end else begin
      lowered_add_q   <= lowered_add_d;
      raised_add_q    <= raised_add_d;
      backoffs_add_q  <= backoffs_add_d;
      transfers_add_q <= transfers_add_d;
      dropout_add_q   <= dropout_add_d;
      boosts_add_q    <= boosts_add_d;
      clear_q         <= clear_i;
    end
  end

  count_t lowered_q;
  count_t raised_q;
  count_t backoffs_q;
  count_t transfers_q;
  count_t dropout_q;
  count_t boosts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lowered_q   <= '0;
      raised_q    <= '0;
      backoffs_q  <= '0;
      transfers_q <= '0;
      dropout_q   <= '0;
      boosts_q    <= '0;
    end else begin
      lowered_q   <= counted(lowered_q, lowered_add_q, clear_q);
      raised_q    <= counted(raised_q, raised_add_q, clear_q);
      backoffs_q  <= counted(backoffs_q, backoffs_add_q, clear_q);
      transfers_q <= counted(transfers_q, add_t'(transfers_add_q), clear_q);
      dropout_q   <= counted(dropout_q, add_t'(dropout_add_q), clear_q);
      boosts_q    <= counted(boosts_q, boosts_add_q, clear_q);
    end
  end

  assign lowered_o   = lowered_q;
  assign raised_o    = raised_q;
  assign backoffs_o  = backoffs_q;
  assign transfers_o = transfers_q;
  assign dropout_o   = dropout_q;
  assign boosts_o    = boosts_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(SettingsInRange, cfg_i.lower <= cfg_i.upper && cfg_i.coarse != '0 &&
                               cfg_i.ramp != '0)
  `PMC_ASSERT(CopyInRange, lower_q <= upper_q && coarse_q != '0 && ramp_q != '0)
  `PMC_ASSERT(BoostInRange, cfg_i.boost_window inside {[1:4]} && cfg_i.boost_threshold != '0)

  logic [CoresPerCluster-1:0] in_bypass;

  for (genvar j = 0; j < CoresPerCluster; j++) begin : g_in_bypass
    assign in_bypass[j] = core_status_o[j].mode == LdoBypass;
  end

  `PMC_ASSERT(BypassAllCores, bypass_q == (&in_bypass))

  `PMC_ASSERT(AddsInRange, lowered_add_q <= add_t'(CoresPerCluster) &&
                           raised_add_q <= add_t'(CoresPerCluster) &&
                           backoffs_add_q <= add_t'(CoresPerCluster) &&
                           boosts_add_q <= add_t'(CoresPerCluster))

  // The counts are checked against their own past in the proof only, because
  // the saturation tests load values into the count flops between edges.
  `PMC_ASSERT_SEQ(ClearTwoEdges, $past(rst_ni, 2) && $past(rst_ni) && $past(clear_i, 2) |->
                                 lowered_q == count_t'($past(lowered_add_d, 2)) &&
                                 raised_q == count_t'($past(raised_add_d, 2)) &&
                                 backoffs_q == count_t'($past(backoffs_add_d, 2)) &&
                                 transfers_q == count_t'($past(transfers_add_d, 2)) &&
                                 dropout_q == count_t'($past(dropout_add_d, 2)) &&
                                 boosts_q == count_t'($past(boosts_add_d, 2)))

endmodule
