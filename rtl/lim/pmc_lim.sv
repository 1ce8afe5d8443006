// =============================================================================
// pmc_lim.sv : package power, current and thermal limiter
// =============================================================================

module pmc_lim
  import pmc_pkg::*;
  import pmc_lim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        enable_i,
    input cfg_lim_t    cfg_i,
    // interval number and domain energies are not used by the loops
    /* verilator lint_off UNUSEDSIGNAL */
    input estimate_t   estimate_i,
    input thermal_t    thermal_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  alert_i,
    input budget_sum_t           floor_sum_i,
    input logic [NumDomains-1:0] vid_falling_i,

    // Socket ceiling of the exchange. Instances without the exchange leave
    // both open, and the defaults keep LIM_PL1 alone in force.
    input budget_t ceiling_i        = '1,
    input logic    ceiling_active_i = 1'b0,

    output budget_req_t budget_o,
    output lim_status_t status_o
);

  `include "pmc_assert.svh"

  localparam budget_t BudgetMax = '1;

  function automatic budget_t max_budget(input budget_t a, input budget_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic error_t to_error(input logic [BudgetW-1:0] value);
    return $signed(ErrorW'(value));
  endfunction

  function automatic error_t to_power_error(input budget_t limit, input loop_avg_t measured);
    return $signed(ErrorW'({limit, PowerErrShift'(0)})) - $signed(ErrorW'(measured));
  endfunction

  function automatic fine_t to_fine(input budget_t value);
    return {value, FineExtraW'(0)};
  endfunction

  // ===========================================================================
  // Alert synchronizer
  // ===========================================================================

  logic alert_sync;
  logic alert_prev_q;
  logic alert_edge;

  pmc_sync #(
      .Width(1)
  ) u_alert_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(alert_i),
      .data_o(alert_sync)
  );

  assign alert_edge = alert_sync & ~alert_prev_q;

  // ===========================================================================
  // Run schedule and sampled inputs
  // ===========================================================================

  logic                   sample;
  logic     [RunStages:1] run_q;
  logic                   tick_q;
  // the alphas and the alert level are taken from cfg_i where they are used
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_lim_t               cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  temp_t                  hottest_q;
  budget_t                pl1_q;
  loop_avg_t              power_fine_q;
  logic                   hold_q;
  logic                   current_bound_q;
  reason_e                reason_q;

  localparam loop_avg_t PowerFineMax = '1;

  loop_avg_t power_fine;
  budget_t   pl1_in_force;

  assign sample = estimate_i.valid & enable_i;
  assign pl1_in_force = (ceiling_active_i && ceiling_i < cfg_i.pl1) ? ceiling_i : cfg_i.pl1;
  assign power_fine = (|estimate_i.package_power[PackagePowerW-1:LoopPowerShift+LoopAvgW]) ?
      PowerFineMax : estimate_i.package_power[LoopPowerShift+:LoopAvgW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= '0;
      tick_q       <= 1'b0;
      cfg_q        <= '0;
      hottest_q    <= '0;
      pl1_q        <= '0;
      power_fine_q <= '0;
      hold_q       <= 1'b0;
    end else if (!enable_i) begin
      run_q <= '0;
    end else begin
      run_q <= {run_q[RunStages-1:1], sample};
      if (sample) begin
        tick_q       <= estimate_i.tick;
        cfg_q        <= cfg_i;
        hottest_q    <= thermal_i.hottest;
        pl1_q        <= pl1_in_force;
        power_fine_q <= power_fine;
        hold_q       <= |vid_falling_i && current_bound_q;
      end
    end
  end

  // ===========================================================================
  // Averages and current
  // ===========================================================================

  budget_t   pl1_average;
  budget_t   pl2_average;
  loop_avg_t pl1_fine;
  loop_avg_t pl2_fine;
  loop_avg_t forecast;
  current_t  current;

  pmc_lim_ewma u_pl1_average (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (~enable_i),
      .sample_i(sample),
      .power_i (estimate_i.package_power),
      .alpha_i   (cfg_i.pl1_alpha),
      .avg_o     (pl1_average),
      .avg_fine_o(pl1_fine)
  );

  pmc_lim_ewma u_pl2_average (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (~enable_i),
      .sample_i(sample),
      .power_i (estimate_i.package_power),
      .alpha_i   (cfg_i.pl2_alpha),
      .avg_o     (pl2_average),
      .avg_fine_o(pl2_fine)
  );

  // ===========================================================================
  // PL2 forecast, weight D x alpha capped at one
  // ===========================================================================

  localparam int unsigned WeightShiftW = 6;
  localparam int unsigned HighPartW = LeadDiffW - LeadSplit;

  loop_avg_t                                 lead_average_q;
  loop_avg_t                                 lead_power_q;
  lead_diff_t                                lead_diff_q;
  logic        [             LeadFracW-1:0] lead_weight_q;
  logic        [          WeightShiftW-1:0] lead_shift_q;
  logic                                      lead_saturate_q;
  logic        [   LeadSplit+LeadFracW-1:0] lead_low_q;
  logic signed [     HighPartW+LeadFracW:0] lead_high_q;
  lead_prod_t                                lead_prod_q;
  loop_avg_t                                 forecast_q;

  logic        [             LeadFracW-1:0] lead_weight;
  logic        [          WeightShiftW-1:0] lead_shift;
  lead_prod_t                                lead_step;
  loop_avg_t                                 forecast_sum;

  assign lead_weight  = LeadFracW'(cfg_q.pl2_lead) * LeadFracW'(cfg_q.pl2_alpha.frac);
  assign lead_shift   = WeightShiftW'(FracW) + WeightShiftW'(cfg_q.pl2_alpha.shift);
  assign lead_step    = lead_prod_q >>> lead_shift_q;
  // The sum lies between the average and the power, so its low bits are exact
  assign forecast_sum = loop_avg_t'(LeadProdW'(lead_average_q) + lead_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_average_q  <= '0;
      lead_power_q    <= '0;
      lead_diff_q     <= '0;
      lead_weight_q   <= '0;
      lead_shift_q    <= '0;
      lead_saturate_q <= 1'b0;
      lead_low_q      <= '0;
      lead_high_q     <= '0;
      lead_prod_q     <= '0;
      forecast_q      <= '0;
    end else begin
      // difference and weight
      if (run_q[StageForecast]) begin
        lead_average_q  <= pl2_fine;
        lead_power_q    <= power_fine_q;
        lead_diff_q     <= $signed({1'b0, power_fine_q}) - $signed({1'b0, pl2_fine});
        lead_weight_q   <= lead_weight;
        lead_shift_q    <= lead_shift;
        lead_saturate_q <= (LeadProdW'(lead_weight) >> lead_shift) != '0;
      end

      // partial products
      if (run_q[StageForecast+1]) begin
        lead_low_q  <= lead_diff_q[LeadSplit-1:0] * lead_weight_q;
        lead_high_q <= $signed(lead_diff_q[LeadDiffW-1:LeadSplit]) * $signed({1'b0, lead_weight_q});
      end

      // product
      if (run_q[StageForecast+2]) begin
        lead_prod_q <= (LeadProdW'(lead_high_q) <<< LeadSplit) + LeadProdW'(lead_low_q);
      end

      // forecast
      if (run_q[StageForecast+3]) begin
        forecast_q <= lead_saturate_q ? lead_power_q : forecast_sum;
      end
    end
  end

  assign forecast = forecast_q;

  pmc_lim_current u_current (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (~enable_i),
      .sample_i (sample),
      .power_i  (estimate_i.power),
      .vinv_i   (estimate_i.vinv),
      .current_o(current)
  );

  // ===========================================================================
  // Loop errors and clamp bounds
  // ===========================================================================

  logic                       loop_start;
  error_t      [NumLoops-1:0] error;
  error_t      [NumLoops-1:0] prop_error;
  error_t                     pl2_average_error;
  pi_gain_t    [NumLoops-1:0] gain;
  budget_t                    floor_sum_sat;
  budget_t                    emin_tick;
  fine_t                      low_q;
  fine_t                      high_q;
  logic signed [     TempW:0] temp_error;

  assign loop_start = run_q[StageError] & tick_q;
  assign floor_sum_sat = (floor_sum_i > budget_sum_t'(BudgetMax)) ? BudgetMax
                                                                  : budget_t'(floor_sum_i);
  assign emin_tick = max_budget(cfg_q.min_budget, floor_sum_sat);

  assign temp_error = $signed(
      {cfg_q.temp[TempW-1], cfg_q.temp}
  ) - $signed(
      {hottest_q[TempW-1], hottest_q}
  );

  assign error[LoopPl1] = to_power_error(pl1_q, pl1_fine);
  assign error[LoopPl2] = to_power_error(cfg_q.pl2, forecast);
  assign error[LoopCurrent] = (to_error(cfg_q.current) - to_error(current)) <<< CurrentErrShift;
  assign error[LoopThermal] = error_t'(temp_error) <<< ThermalErrShift;

  // The PL2 proportional term acts on the average, and never raises the
  // budget while the forecast is above the limit
  assign pl2_average_error = to_power_error(cfg_q.pl2, pl2_fine);
  assign prop_error[LoopPl1] = error[LoopPl1];
  assign prop_error[LoopPl2] = (error[LoopPl2] < 0 && pl2_average_error > 0) ? '0 : pl2_average_error;
  assign prop_error[LoopCurrent] = error[LoopCurrent];
  assign prop_error[LoopThermal] = error[LoopThermal];

  assign gain[LoopPl1] = cfg_q.pl1_gain;
  assign gain[LoopPl2] = cfg_q.pl2_gain;
  assign gain[LoopCurrent] = cfg_q.current_gain;
  assign gain[LoopThermal] = cfg_q.thermal_gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q  <= '0;
      high_q <= '0;
    end else if (loop_start) begin
      low_q  <= to_fine(emin_tick);
      high_q <= to_fine(max_budget(cfg_q.max_budget, emin_tick));
    end
  end

  // ===========================================================================
  // PI loops
  // ===========================================================================

  fine_t [NumLoops-1:0] proposal;
  logic  [NumLoops-1:0] bind_rule;
  fine_t [NumLoops-1:0] limit;
  logic  [NumLoops-1:0] hold;
  logic                 track;
  fine_t                issued_q;

  assign track = run_q[StageTrack] & tick_q;

  // power loops start from their limit, the current loop holds during VID decreases
  assign bind_rule[LoopPl1] = 1'b1;
  assign bind_rule[LoopPl2] = 1'b1;
  assign bind_rule[LoopCurrent] = 1'b0;
  assign bind_rule[LoopThermal] = 1'b0;
  assign limit[LoopPl1] = to_fine(pl1_q);
  assign limit[LoopPl2] = to_fine(cfg_q.pl2);
  assign limit[LoopCurrent] = '0;
  assign limit[LoopThermal] = '0;
  assign hold[LoopPl1] = 1'b0;
  assign hold[LoopPl2] = 1'b0;
  assign hold[LoopCurrent] = hold_q;
  assign hold[LoopThermal] = 1'b0;

  for (genvar i = 0; i < NumLoops; i++) begin : g_loop
    pmc_lim_pi u_pi (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (~enable_i),
        .clear_value_i(to_fine(cfg_i.max_budget)),
        .start_i      (loop_start),
        .error_i      (error[i]),
        .prop_error_i (prop_error[i]),
        .gain_i       (gain[i]),
        .low_i        (low_q),
        .high_i       (high_q),
        .bind_rule_i  (bind_rule[i]),
        .limit_i      (limit[i]),
        .hold_i       (hold[i]),
        .track_i      (track),
        .budget_i     (issued_q),
        .proposal_o   (proposal[i])
    );
  end

  // ===========================================================================
  // Min-select, ties toward the higher reason code
  // ===========================================================================

  fine_t   pair_low_value;
  reason_e pair_low_reason;
  fine_t   pair_high_value;
  reason_e pair_high_reason;
  fine_t   smallest_q;
  reason_e selected_q;

  always_comb begin
    if (proposal[LoopPl2] <= proposal[LoopPl1]) begin
      pair_low_value  = proposal[LoopPl2];
      pair_low_reason = ReasonPl2;
    end else begin
      pair_low_value  = proposal[LoopPl1];
      pair_low_reason = ReasonPl1;
    end
    if (proposal[LoopThermal] <= proposal[LoopCurrent]) begin
      pair_high_value  = proposal[LoopThermal];
      pair_high_reason = ReasonThermal;
    end else begin
      pair_high_value  = proposal[LoopCurrent];
      pair_high_reason = ReasonCurrent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smallest_q <= '0;
      selected_q <= ReasonNone;
    end else if (run_q[StageSelect]) begin
      if (pair_high_value <= pair_low_value) begin
        smallest_q <= pair_high_value;
        selected_q <= pair_high_reason;
      end else begin
        smallest_q <= pair_low_value;
        selected_q <= pair_low_reason;
      end
    end
  end

  // ===========================================================================
  // Issue of tick and alert passes
  // ===========================================================================

  logic    issue_tick;
  logic    issue_alert;
  budget_t emin_now_q;
  budget_t alert_eff_q;
  budget_t max_now_q;
  budget_t last_budget;
  logic    passed_q;
  fine_t   tick_clamped;
  fine_t   tick_fine;
  logic    tick_alert;
  logic    tick_current;
  budget_t alert_budget;
  logic    floors_above_q;
  logic    issue_floor_bind;
  budget_t issue_budget;
  reason_e issue_reason;

  logic    start_q;
  logic    pass_alert_q;
  budget_t budget_q;
  logic    floor_bind_q;
  logic    floor_event_q;
  logic    alert_event_q;

  // An alert edge in the issue cycle marks the tick pass as an alert pass, so
  // the allocator still drops the grants at once.
  assign issue_tick  = run_q[StageIssue] & tick_q & enable_i;
  assign issue_alert = alert_edge & enable_i;


  // Bounds are registered from the previous cycle to keep the issue step short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emin_now_q     <= '0;
      alert_eff_q    <= '0;
      max_now_q      <= '0;
      floors_above_q <= 1'b0;
    end else begin
      emin_now_q     <= max_budget(cfg_i.min_budget, floor_sum_sat);
      max_now_q      <= cfg_i.max_budget;
      alert_eff_q    <= max_budget(cfg_i.alert_level, max_budget(cfg_i.min_budget, floor_sum_sat));
      floors_above_q <= floor_sum_sat > cfg_i.min_budget;
    end
  end

  // tick result
  assign tick_current = selected_q == ReasonCurrent && smallest_q < to_fine(cfg_q.max_budget);
  assign tick_alert   = alert_sync && to_fine(alert_eff_q) <= smallest_q;
  assign tick_clamped = tick_alert ? to_fine(alert_eff_q) : smallest_q;
  assign tick_fine    = (tick_clamped < to_fine(emin_now_q)) ? to_fine(emin_now_q) : tick_clamped;

  // An alert before the first pass starts from the maximum, not from the reset budget
  assign last_budget  = passed_q ? budget_q : max_now_q;
  assign alert_budget = max_budget((alert_eff_q < last_budget) ? alert_eff_q : last_budget, emin_now_q);

  always_comb begin
    if (issue_tick) begin
      issue_budget     = tick_fine[FineExtraW+:BudgetW];
      issue_floor_bind = tick_fine == to_fine(emin_now_q) && floors_above_q;
      if (issue_floor_bind) issue_reason = ReasonFloor;
      else if (tick_alert) issue_reason = ReasonAlert;
      else if (smallest_q < to_fine(cfg_q.max_budget)) issue_reason = selected_q;
      else issue_reason = ReasonNone;
    end else begin
      issue_budget     = alert_budget;
      issue_floor_bind = alert_budget == emin_now_q && floors_above_q;
      if (issue_floor_bind) issue_reason = ReasonFloor;
      else if (alert_eff_q <= last_budget) issue_reason = ReasonAlert;
      else issue_reason = reason_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_prev_q  <= 1'b0;
      start_q       <= 1'b0;
      pass_alert_q  <= 1'b0;
      budget_q      <= '0;
      reason_q      <= ReasonNone;
      floor_bind_q  <= 1'b0;
      floor_event_q <= 1'b0;
      alert_event_q <= 1'b0;
      issued_q      <= '0;
      passed_q      <= 1'b0;
      current_bound_q <= 1'b0;
    end else begin
      alert_prev_q  <= alert_sync;
      alert_event_q <= alert_edge;
      start_q       <= issue_tick | issue_alert;
      floor_event_q <= 1'b0;
      if (issue_tick || issue_alert) begin
        pass_alert_q  <= issue_alert;
        budget_q      <= issue_budget;
        reason_q      <= issue_reason;
        floor_bind_q  <= issue_floor_bind;
        floor_event_q <= issue_floor_bind & ~floor_bind_q;
      end
      if (issue_tick) issued_q <= tick_fine;

      // The current loop stays the cause of a cut through alert and floor passes
      if (!enable_i) current_bound_q <= 1'b0;
      else if (issue_tick) current_bound_q <= tick_current;
      if (!enable_i) passed_q <= 1'b0;
      else if (issue_tick || issue_alert) passed_q <= 1'b1;
    end
  end

  assign budget_o.start        = start_q;
  assign budget_o.alert        = pass_alert_q;
  assign budget_o.budget       = budget_q;
  assign budget_o.reason       = reason_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  assign status_o.reason       = reason_q;
  assign status_o.floor_bind   = floor_bind_q;
  assign status_o.alert_active = alert_sync;
  assign status_o.budget       = budget_q;
  assign status_o.pl1_average  = pl1_average;
  assign status_o.pl2_average  = pl2_average;
  assign status_o.current      = current;
  assign status_o.alert_event  = alert_event_q;
  assign status_o.floor_event  = floor_event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic proposals_in_bounds;

  always_comb begin
    proposals_in_bounds = 1'b1;
    for (int i = 0; i < NumLoops; i++) begin
      if (proposal[i] < low_q || proposal[i] > high_q) proposals_in_bounds = 1'b0;
    end
  end

  logic forecast_between;

  assign forecast_between = (forecast_q >= lead_average_q && forecast_q <= lead_power_q) ||
                            (forecast_q <= lead_average_q && forecast_q >= lead_power_q);

  `PMC_ASSERT(Pl1WithinLimit, pl1_q <= cfg_q.pl1)
  `PMC_ASSERT(Pl1AloneWithoutCeiling, ceiling_active_i || !sample || pl1_in_force == cfg_i.pl1)
  `PMC_ASSERT(ForecastBetween, !(run_q[StageError] && tick_q) || forecast_between)
  `PMC_ASSERT(IssueCoversMinimum, !(issue_tick || issue_alert) || issue_budget >= emin_now_q)
  `PMC_ASSERT(ProposalsInBounds, !(run_q[StageSelect] && tick_q) || proposals_in_bounds)
  `PMC_ASSERT(EstimateNotInFlight, !(sample && |run_q))
  `PMC_ASSERT_SEQ(BudgetCoversMinimum, budget_o.start |-> budget_o.budget >= $past(emin_now_q))
  `PMC_ASSERT_SEQ(BudgetHeld, !budget_o.start |-> $stable(budget_o.budget))

endmodule
