// =============================================================================
// pmc_pwe_pass.sv : domain pass, power, energy and package sum
// =============================================================================

module pmc_pwe_pass
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
  import pmc_pwe_volt_pkg::*;
  import pmc_seq_vid_pkg::vid_vinv;
(
    input logic clk_i,
    input logic rst_ni,

    // pass start, cycle P
    input logic          start_i,
    // core leakage run, nine cycles after every boundary
    input logic          run_i,
    input interval_num_t number_i,
    input logic          tick_i,
    input logic          enable_i,

    // bypassed cluster sums, valid from cycle P+3
    input cluster_energy_t [NumClusters-1:0] sum_i,
    // core energies, valid from cycle P+1
    input core_energy_t    [   NumCores-1:0] energy_i,

    // flags and mean codes of the summed interval and of the run's interval
    input core_charge_t [NumCores-1:0] pass_core_i,
    input core_charge_t [NumCores-1:0] run_core_i,

    // interval values, taken in cycle P
    input interval_point_t [NumDomains-1:0] point_i,
    input interval_rate_t                   rate_i,

    // uncore energy sampled at the pass start, the rest at the run start
    input logic       [NumDomains-1:0][TempW-1:0] temp_i,
    input logic       [UncoreDynW-1:0]            uncore_dyn_i,
    input leak_axis_t                             axis_i,
    input logic       [NumDomains-1:0][GainW-1:0] scale_i,

    input leak_table_t leak_table_i,
    input logic        leak_valid_i,

    output estimate_t     estimate_o,
    output interval_num_t number_o
);

  `include "pmc_assert.svh"

  localparam int unsigned DomainW = DomainIdxW;
  localparam int unsigned PhaseW = 5;
  localparam int unsigned IssueFirst = 2;
  localparam int unsigned PipeLen = 16;
  localparam int unsigned MergeStage = 5;
  localparam int unsigned PowerStage = 11;
  localparam int unsigned PackageStage = 12;
  localparam int unsigned EnergyStage = 15;
  localparam int unsigned CoreLeakStage = 5;
  localparam int unsigned BypassedStage = 9;
  localparam int unsigned DynProductW = ScaledEnergyW + RecipW;
  localparam int unsigned DynPowerW = DynProductW - 26;
  localparam int unsigned DynEnergyOutW = ScaledEnergyW - 23;
  localparam int unsigned LeakProductW = (TotalLeakW - 16) + PeriodW;
  localparam int unsigned EdynDelay = 9;
  localparam int unsigned ScaledDelay = 3;
  localparam int unsigned RatioPhase = 3;
  localparam int unsigned RegDynProductW = RegEnergyW + 2 * VsqW;
  localparam int unsigned CoreLeakProductW = CoreLeakW + VoltW;
  localparam int unsigned BypassedW = $clog2(CoresPerCluster + 1);
  localparam logic [DomainW-1:0] LastDomain = DomainW'(NumDomains - 1);
  localparam logic [PowerW:0] PowerMax = {1'b0, {PowerW{1'b1}}};

  // ===========================================================================
  // Pass control and sampling
  // ===========================================================================

  logic                                          running_q;
  logic            [    PhaseW-1:0]              phase_q;
  interval_num_t                                 number_q;
  logic                                          tick_q;
  logic            [NumDomains-1:0][  TempW-1:0] temp_q;
  logic            [UncoreDynW-1:0]              uncore_q;
  leak_axis_t                                    axis_q;
  logic            [NumDomains-1:0][  GainW-1:0] scale_q;
  interval_point_t [NumDomains-1:0]              point_q;
  interval_rate_t                                rate_q;
  logic                                          issue;
  logic            [   DomainW-1:0]              issue_domain;
  logic            [   PipeLen-1:0]              pipe_valid_q;
  logic            [   PipeLen-1:0][DomainW-1:0] pipe_domain_q;

  assign issue = running_q && phase_q >= PhaseW'(IssueFirst) &&
      phase_q < PhaseW'(IssueFirst + NumDomains);
  assign issue_domain = DomainW'(phase_q - PhaseW'(IssueFirst));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      phase_q   <= '0;
    end else if (running_q) begin
      phase_q <= phase_q + PhaseW'(1);
      if (phase_q == PhaseW'(IssueFirst + NumDomains - 1)) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      number_q <= number_i;
      tick_q   <= tick_i;
      uncore_q <= uncore_dyn_i;
      point_q  <= point_i;
      rate_q   <= rate_i;
    end
    if (run_i) begin
      temp_q  <= temp_i;
      axis_q  <= axis_i;
      scale_q <= scale_i;
    end
  end

  // ===========================================================================
  // Uncore energy and interval length in time units
  // ===========================================================================

  logic [  UncoreDynW+IntervalLenW-1:0] uncore_energy;
  logic [IntervalLenW+PeriodConstW-1:0] period_product;
  logic [                  PeriodW-1:0] period_q;

  pmc_pwe_mul #(
      .AW(UncoreDynW),
      .BW(IntervalLenW)
  ) u_mul_uncore (
      .clk_i(clk_i),
      .a_i  (uncore_q),
      .b_i  (rate_q.len),
      .p_o  (uncore_energy)
  );

  pmc_pwe_mul #(
      .AW(IntervalLenW),
      .BW(PeriodConstW)
  ) u_mul_period (
      .clk_i(clk_i),
      .a_i  (rate_q.len),
      .b_i  (PeriodConst),
      .p_o  (period_product)
  );

  always_ff @(posedge clk_i) begin
    period_q <= PeriodW'((period_product + (IntervalLenW + PeriodConstW)'(1 << 11)) >> 12);
  end

  // ===========================================================================
  // Core leakage run
  // ===========================================================================

  localparam int unsigned RunCountW = 7;
  localparam int unsigned RunFirst = IssueFirst + NumDomains + 1;
  localparam int unsigned RunResult = RunFirst + 12;
  localparam int unsigned RunProduct = RunResult + 4;
  localparam int unsigned RunLast = RunProduct + NumCores - 1;

  logic                                        run_q;
  logic  [       RunCountW-1:0]                run_count_q;
  logic                                        run_issue;
  logic  [        CoreIdxW-1:0]                run_issue_core;
  logic                                        run_window_q;
  logic  [        CoreIdxW-1:0]                run_next_core;
  logic                                        run_regulating_q;
  vinv_t                                       run_vinv_q;
  logic                                        run_product_valid;
  logic  [        CoreIdxW-1:0]                run_product_core;
  logic  [      LeakPowerW-1:0]                leak_power;
  logic  [      LeakPowerW-1:0]                run_leak;
  logic  [LeakPowerW+VinvW-1:0]                run_product;
  logic  [       CoreLeakW-1:0]                run_total;
  logic  [       CoreLeakW-1:0]                run_acc_q;
  logic  [     NumClusters-1:0][CoreLeakW-1:0] core_leak_q;
  logic                                        core_leak_write;

  assign run_issue = run_q && run_count_q >= RunCountW'(RunFirst) &&
      run_count_q < RunCountW'(RunFirst + NumCores);
  assign run_issue_core = CoreIdxW'(run_count_q - RunCountW'(RunFirst));
  assign run_next_core = CoreIdxW'(run_count_q - RunCountW'(RunResult - 1));
  assign run_product_valid = run_q && run_count_q >= RunCountW'(RunProduct);
  assign run_product_core = CoreIdxW'(run_count_q - RunCountW'(RunProduct));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      run_count_q  <= '0;
      run_window_q <= 1'b0;
    end else begin
      run_window_q <= run_q && run_count_q >= RunCountW'(RunResult - 1) &&
          run_count_q < RunCountW'(RunResult + NumCores - 1);
      if (run_i) begin
        run_q       <= 1'b1;
        run_count_q <= '0;
      end else if (run_q) begin
        run_count_q <= run_count_q + RunCountW'(1);
        if (run_count_q == RunCountW'(RunLast)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // flag and 1/V of each core one cycle ahead of its leakage
  always_ff @(posedge clk_i) begin
    run_regulating_q <= run_core_i[run_next_core].regulating;
    run_vinv_q <= vid_vinv(run_core_i[run_next_core].vid);
  end

  // a bypassed core of the run adds nothing
  assign run_leak = run_window_q && run_regulating_q ? leak_power : '0;

  assign run_total = (run_product_core[ClusterIdxW-1:0] == '0 ? '0 : run_acc_q) +
      CoreLeakW'(run_product);
  assign core_leak_write = run_product_valid && run_product_core[ClusterIdxW-1:0] == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_leak_q <= '0;
    end else if (core_leak_write) begin
      core_leak_q[run_product_core[CoreIdxW-1-:ClusterIdxW]] <= run_total;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_product_valid) begin
      run_acc_q <= run_total;
    end
  end

  // ===========================================================================
  // Regulating cores, one cluster per cycle on eight lanes
  // ===========================================================================

  logic                                                      lane_select;
  logic         [    ClusterIdxW-1:0]                        lane_cluster;
  core_energy_t [CoresPerCluster-1:0]                        lane_energy_q;
  volt_t        [CoresPerCluster-1:0]                        lane_volt_q;
  logic         [CoresPerCluster-1:0][CoreEnergyW+VoltW-1:0] lane_product;
  logic         [                1:0][CoreEnergyW+VoltW+1:0] lane_quad_q;
  logic         [     RegEnergyW-1:0]                        lane_sum_q;
  logic         [        DomainW-1:0]                        ratio_domain;
  vsq_t                                                      ratio_vsq_q;
  vinv_t                                                     ratio_vinv_q;
  logic         [         2*VsqW-1:0]                        ratio;
  logic         [ RegDynProductW-1:0]                        reg_product;

  assign lane_select  = running_q && phase_q < PhaseW'(NumClusters);
  assign lane_cluster = ClusterIdxW'(phase_q);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < CoresPerCluster; j++) begin
      lane_energy_q[j] <= lane_select && pass_core_i[lane_cluster*CoresPerCluster+j].regulating ?
          energy_i[lane_cluster*CoresPerCluster+j] : '0;
      lane_volt_q[j] <= vid_volt(pass_core_i[lane_cluster*CoresPerCluster+j].vid);
    end
  end

  for (genvar j = 0; j < CoresPerCluster; j++) begin : g_lane
    pmc_pwe_mul #(
        .AW(CoreEnergyW),
        .BW(VoltW)
    ) u_mul_volt (
        .clk_i(clk_i),
        .a_i  (lane_energy_q[j]),
        .b_i  (lane_volt_q[j]),
        .p_o  (lane_product[j])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) begin
      lane_quad_q[i] <= (CoreEnergyW + VoltW + 2)'(lane_product[4*i]) +
          (CoreEnergyW + VoltW + 2)'(lane_product[4*i+1]) +
          (CoreEnergyW + VoltW + 2)'(lane_product[4*i+2]) +
          (CoreEnergyW + VoltW + 2)'(lane_product[4*i+3]);
    end
    lane_sum_q <= RegEnergyW'(lane_quad_q[0]) + RegEnergyW'(lane_quad_q[1]);
  end

  // rail V squared times 1/V, ready with the lane sum of the same domain
  assign ratio_domain = DomainW'(phase_q - PhaseW'(RatioPhase));

  always_ff @(posedge clk_i) begin
    ratio_vsq_q  <= ratio_domain <= LastDomain ? point_q[ratio_domain].vsq : '0;
    ratio_vinv_q <= ratio_domain <= LastDomain ? point_q[ratio_domain].vinv : '0;
  end

  pmc_pwe_mul #(
      .AW(VsqW),
      .BW(VinvW)
  ) u_mul_ratio (
      .clk_i(clk_i),
      .a_i  (ratio_vsq_q),
      .b_i  (ratio_vinv_q),
      .p_o  (ratio)
  );

  pmc_pwe_mul #(
      .AW(RegEnergyW),
      .BW(2 * VsqW)
  ) u_mul_reg (
      .clk_i(clk_i),
      .a_i  (lane_sum_q),
      .b_i  (ratio),
      .p_o  (reg_product)
  );

  // ===========================================================================
  // Stage 0: one domain per cycle
  // ===========================================================================

  logic                   stage_valid_q;
  logic  [   DomainW-1:0] stage_domain_q;
  logic  [DynEnergyW-1:0] stage_energy_q;
  vsq_t                   stage_vsq_q;
  vid_t                   stage_vid_q;
  temp_t                  stage_temp_q;
  logic  [     GainW-1:0] stage_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
    end
  end

  // the run feeds the interpolator in the cycles the pass leaves free
  always_ff @(posedge clk_i) begin
    stage_domain_q <= issue_domain;
    stage_energy_q <= issue_domain == LastDomain ? DynEnergyW'(uncore_energy) :
        DynEnergyW'(sum_i[issue_domain[ClusterIdxW-1:0]]);
    stage_vsq_q <= point_q[issue_domain].vsq;
    if (run_issue) begin
      stage_vid_q   <= run_core_i[run_issue_core].vid;
      stage_temp_q  <= temp_q[run_issue_core[CoreIdxW-1-:ClusterIdxW]];
      stage_scale_q <= scale_q[run_issue_core[CoreIdxW-1-:ClusterIdxW]];
    end else begin
      stage_vid_q   <= point_q[issue_domain].vid;
      stage_temp_q  <= temp_q[issue_domain];
      stage_scale_q <= scale_q[issue_domain];
    end
  end

  // ===========================================================================
  // Dynamic power and energy
  // ===========================================================================

  logic [ScaledEnergyW-1:0]                      scaled_energy;
  logic [  ScaledDelay-1:0][  ScaledEnergyW-1:0] scaled_delay_q;
  logic [ScaledEnergyW-1:0]                      reg_scaled;
  logic [ScaledEnergyW-1:0]                      dyn_scaled_q;
  logic [  DynProductW-1:0]                      dyn_product;
  logic [    DynPowerW-1:0]                      dyn_power_q;
  logic [    EdynDelay-1:0][  DynEnergyOutW-1:0] dyn_energy_q;

  pmc_pwe_mul #(
      .AW(DynEnergyW),
      .BW(VsqW)
  ) u_mul_vsq (
      .clk_i(clk_i),
      .a_i  (stage_energy_q),
      .b_i  (stage_vsq_q),
      .p_o  (scaled_energy)
  );

  // The bypassed product waits three cycles for the regulating term, in the
  // slack that the dynamic power has ahead of the leakage. The rounding of the
  // term is taken as the carry into the sum.
  assign reg_scaled = ScaledEnergyW'(reg_product >> 29);

  always_ff @(posedge clk_i) begin
    scaled_delay_q <= {scaled_delay_q[ScaledDelay-2:0], scaled_energy};
    dyn_scaled_q   <= scaled_delay_q[ScaledDelay-1] + reg_scaled +
        ScaledEnergyW'(reg_product[28]);
  end

  pmc_pwe_mul #(
      .AW(ScaledEnergyW),
      .BW(RecipW)
  ) u_mul_recip (
      .clk_i(clk_i),
      .a_i  (dyn_scaled_q),
      .b_i  (rate_q.recip),
      .p_o  (dyn_product)
  );

  always_ff @(posedge clk_i) begin
    dyn_energy_q <= {
      dyn_energy_q[EdynDelay-2:0], DynEnergyOutW'((dyn_scaled_q + ScaledEnergyW'(1 << 22)) >> 23)
    };
    dyn_power_q <= DynPowerW'((dyn_product + DynProductW'(1 << 25)) >> 26);
  end

  // ===========================================================================
  // Leakage power and energy
  // ===========================================================================

  logic  [          TotalLeakW-1:0] total_leak_q;
  logic  [        LeakProductW-1:0] leak_product;
  logic  [        LeakProductW-1:0] leak_rounded;
  logic  [           CoreLeakW-1:0] core_leak_sel_q;
  volt_t                            rail_volt_q;
  logic  [    CoreLeakProductW-1:0] core_leak_product;
  logic  [           BypassedW-1:0] bypassed;
  logic  [           BypassedW-1:0] bypassed_q;
  logic  [LeakPowerW+BypassedW-1:0] bypassed_leak;

  pmc_pwe_leak u_leak (
      .clk_i        (clk_i),
      .temp_i       (stage_temp_q),
      .vid_i        (stage_vid_q),
      .scale_i      (stage_scale_q),
      .axis_i       (axis_q),
      .table_i      (leak_table_i),
      .table_valid_i(leak_valid_i),
      .power_o      (leak_power)
  );

  // regulating cores of the domain, at the rail voltage of the interval
  always_ff @(posedge clk_i) begin
    if (pipe_domain_q[CoreLeakStage] == LastDomain) begin
      core_leak_sel_q <= '0;
    end else begin
      core_leak_sel_q <= core_leak_q[pipe_domain_q[CoreLeakStage][ClusterIdxW-1:0]];
    end
    rail_volt_q <= vid_volt(point_q[pipe_domain_q[CoreLeakStage]].vid);
  end

  // The run and the pass take this multiplier in turn, the pass from P+11 to
  // P+18 and the run from P+25, so the core 1/V products need no multiplier of
  // their own.
  pmc_pwe_mul #(
      .AW(CoreLeakW),
      .BW(VoltW)
  ) u_mul_core_leak (
      .clk_i(clk_i),
      .a_i  (run_window_q ? CoreLeakW'(run_leak) : core_leak_sel_q),
      .b_i  (run_window_q ? run_vinv_q : rail_volt_q),
      .p_o  (core_leak_product)
  );

  assign run_product = (LeakPowerW + VinvW)'(core_leak_product);

  // bypassed cores of the domain, eight for the uncore
  always_comb begin
    bypassed = BypassedW'(CoresPerCluster);
    if (pipe_domain_q[BypassedStage] != LastDomain) begin
      for (int j = 0; j < CoresPerCluster; j++) begin
        bypassed -= BypassedW'(
            pass_core_i[pipe_domain_q[BypassedStage][ClusterIdxW-1:0]*CoresPerCluster+j].regulating);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bypassed_q <= bypassed;
  end

  assign bypassed_leak = leak_power * bypassed_q;

  always_ff @(posedge clk_i) begin
    total_leak_q <= TotalLeakW'((bypassed_leak + (LeakPowerW + BypassedW)'(4)) >> 3) +
        TotalLeakW'((core_leak_product + CoreLeakProductW'(1 << 31)) >> 32);
  end

  pmc_pwe_mul #(
      .AW(TotalLeakW - 16),
      .BW(PeriodW)
  ) u_mul_leak_energy (
      .clk_i(clk_i),
      .a_i  (total_leak_q[TotalLeakW-1:16]),
      .b_i  (period_q),
      .p_o  (leak_product)
  );

  assign leak_rounded = (leak_product + LeakProductW'(1 << 31)) >> 32;

  // ===========================================================================
  // Results
  // ===========================================================================

  logic           [    PowerW+1:0] power_sum;
  power_t                          power_q;
  power_t         [NumDomains-1:0] power_stage_q;
  energy_t        [NumDomains-1:0] energy_stage_q;
  package_power_t                  package_q;
  logic                            publish_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      publish_q    <= 1'b0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeLen-2:0], stage_valid_q};
      publish_q    <= pipe_valid_q[EnergyStage] && pipe_domain_q[EnergyStage] == LastDomain;
    end
  end

  assign power_sum = (PowerW + 2)'(dyn_power_q) + (PowerW + 2)'(total_leak_q);

  always_ff @(posedge clk_i) begin
    pipe_domain_q <= {pipe_domain_q[PipeLen-2:0], stage_domain_q};
    if (pipe_valid_q[PowerStage]) begin
      power_q <= (dyn_power_q > DynPowerW'(PowerMax) || power_sum > (PowerW + 2)'(PowerMax)) ?
          PowerMax[PowerW-1:0] : power_sum[PowerW-1:0];
      power_stage_q[pipe_domain_q[PowerStage]] <= (dyn_power_q > DynPowerW'(PowerMax) ||
          power_sum > (PowerW + 2)'(PowerMax)) ? PowerMax[PowerW-1:0] : power_sum[PowerW-1:0];
    end
    if (pipe_valid_q[PackageStage]) begin
      package_q <= (pipe_domain_q[PackageStage] == '0 ? '0 : package_q) + PackagePowerW'(power_q);
    end
    // leakage energy rounded by the carry into the sum
    if (pipe_valid_q[EnergyStage]) begin
      energy_stage_q[pipe_domain_q[EnergyStage]] <= EnergyW'(dyn_energy_q[EdynDelay-1]) +
          EnergyW'(leak_product[LeakProductW-1:32]) + EnergyW'(leak_product[31]);
    end
  end

  // ===========================================================================
  // Publication
  // ===========================================================================

  estimate_t estimate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
    end else begin
      estimate_q.valid <= publish_q && enable_i;
      if (publish_q) begin
        estimate_q.tick          <= tick_q;
        estimate_q.number        <= number_q;
        estimate_q.power         <= power_stage_q;
        estimate_q.energy        <= energy_stage_q;
        estimate_q.package_power <= package_q;
        for (int d = 0; d < NumDomains; d++) begin
          estimate_q.vinv[d] <= point_q[d].vinv;
        end
      end
    end
  end

  assign estimate_o = estimate_q;
  assign number_o   = estimate_q.number;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(NoStartWhileRunning, !(start_i && running_q))
  `PMC_ASSERT(NoRunWhileRunning, !(run_i && run_q))
  `PMC_ASSERT(CoreLeakReadBeforeWrite, !(core_leak_write && pipe_valid_q[CoreLeakStage]))
  `PMC_ASSERT(RunAfterPassIssue, !(run_issue && issue))
  `PMC_ASSERT(SharedMultiplierFree, !(run_window_q && pipe_valid_q[CoreLeakStage+1]))
  `PMC_ASSERT(
      ScaledEnergyFits,
      !pipe_valid_q[MergeStage] || {1'b0, scaled_delay_q[ScaledDelay-1]} + {1'b0, reg_scaled} + (ScaledEnergyW + 1)'(reg_product[28]) < {1'b1, {ScaledEnergyW{1'b0}}})
  `PMC_ASSERT(LeakEnergyFits,
              !pipe_valid_q[EnergyStage] || leak_rounded[LeakProductW-1:EnergyW] == '0)
  `PMC_ASSERT(
      EnergyNoOverflow,
      !pipe_valid_q[EnergyStage] || {1'b0, EnergyW'(dyn_energy_q[EdynDelay-1])} + {1'b0, EnergyW'(leak_rounded)} < {1'b1, {EnergyW{1'b0}}})
  `PMC_ASSERT(
      UncoreFits,
      !issue || issue_domain != LastDomain || uncore_energy[UncoreDynW+IntervalLenW-1:DynEnergyW] == '0)

endmodule
