// =============================================================================
// pmc_loop_activity.sv : core activity plant and telemetry sender
// =============================================================================

module pmc_loop_activity
  import pmc_pkg::*;
#(
  parameter int unsigned HintLead = 4
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // interval broadcast
  input  logic                                  strobe_i,
  input  logic [IntervalNumW-1:0]               number_i,

  // clocks, rails, droop response and temperature in force
  input  logic [NumDomains-1:0][DivW-1:0]       divider_i,
  input  logic [NumRails-1:0][VidW-1:0]         vid_i,
  input  logic [NumClusters-1:0][SkipW-1:0]     skip_i,
  input  logic [NumCores-1:0][ThrottleW-1:0]    throttle_i,
  input  logic [NumDomains-1:0][31:0]           temp_i,

  // cores on their LDOs, and every core's supply in 1/16 VID
  input  logic                                  ldo_i,
  input  logic [NumCores-1:0][15:0]             supply_i,

  // workload, activity U2.14 per cluster, noise sigmas U0.16
  input  logic [NumClusters-1:0][15:0]          level_i,
  input  logic [15:0]                           cluster_noise_i,
  input  logic [15:0]                           core_noise_i,
  input  logic [63:0]                           seed_i,
  // activity U2.14 that fills every issue slot of a core
  input  logic [15:0]                           hint_full_i,

  // power law, the estimator's coefficients and leakage table
  input  logic [NumEvents-1:0][15:0]            rate_i,
  input  logic [NumEvents-1:0][CoefW-1:0]       coef_i,
  input  logic [UncoreDynW-1:0]                 uncore_dyn_i,
  input  logic [LeakEntries-1:0][LeakW-1:0]     leak_i,
  input  logic [NumDomains-1:0][GainW-1:0]      leak_scale_i,
  input  logic [31:0]                           leak_axis_i,

  // telemetry stream
  output logic                                  tlm_tvalid_o,
  input  logic                                  tlm_tready_i,
  output logic [63:0]                           tlm_tdata_o,
  output logic                                  tlm_tlast_o,
  output logic [CoreIdxW-1:0]                   tlm_tid_o,
  output logic [IntervalNumW-1:0]               tlm_tuser_o,

  // true power of the interval that ended, 2^-32 W
  output logic                                  power_valid_o,
  output logic [NumDomains-1:0][63:0]           power_o,
  output logic [IntervalNumW-1:0]               power_number_o,
  output logic [31:0]                           interval_count_o,
  output logic [31:0]                           overruns_o,

  // issue-rate hint of every core, HintLead cycles ahead of its activity
  output logic [NumCores-1:0][HintW-1:0]        hint_o,

  // activity of every core in force, U16.16
  output logic [NumCores-1:0][31:0]             activity_o
);

  `include "pmc_assert.svh"

  localparam int unsigned RecordW    = NumEvents * EventW;
  localparam int unsigned CycleScale = 16 * 16 * 8;
  localparam real         PeriodS    = 2.5e-9;
  localparam real         VoltStep   = 0.005;
  localparam int unsigned VidOffset  = 90;

  // ---- State -------------------------------------------------------------------

  real                              load_q     [NumCores];
  real                              charged_q  [NumCores];
  logic [63:0]                      uncore_weighted_q;
  logic [NumRails-1:0][31:0]        vid_sum_q;
  logic [NumCores-1:0][31:0]        supply_sum_q;
  logic [31:0]                      length_q;
  real                              planned_q  [NumCores];
  real                              lead_q     [HintLead][NumCores];
  real                              carry_q    [NumCores][NumEvents];
  logic [63:0]                      random_q;

  logic [NumCores-1:0][RecordW-1:0] record_q;
  logic                             sending_q;
  logic [CoreIdxW-1:0]              core_q;
  logic [1:0]                       beat_q;
  logic [IntervalNumW-1:0]          tuser_q;

  // ---- Helpers -------------------------------------------------------------------

  function automatic logic [63:0] next_random(logic [63:0] state);
    logic [63:0] x;
    x = state;
    x = x ^ (x >> 12);
    x = x ^ (x << 25);
    x = x ^ (x >> 27);
    return x;
  endfunction

  // Irwin-Hall sum of twelve uniforms, unit variance
  function automatic real gaussian(inout logic [63:0] state);
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) begin
      state = next_random(state);
      sum += real'(state >> 11) / 9007199254740992.0;
    end
    return sum - 6.0;
  endfunction

  function automatic real leak_entry(int unsigned i, int unsigned j);
    return real'(leak_i[8 * i + j]) / 1024.0;
  endfunction

  // Bilinear surface through the leakage table on the estimator's axes, in W
  // before the domain scale
  function automatic real leakage(real celsius, real vid);
    real         pt, pv, wt, wv, step_t, step_v, a0, a1;
    int unsigned it, iv, i0, i1, j0, j1;
    step_t = real'(1 << leak_axis_i[15:12]);
    step_v = real'(1 << leak_axis_i[26:24]);
    pt = celsius * 8.0 - real'($signed(leak_axis_i[11:0]));
    pv = vid - real'(leak_axis_i[23:16]);
    if (pt < 0.0) pt = 0.0;
    if (pv < 0.0) pv = 0.0;
    it = int'($floor(pt / step_t));
    iv = int'($floor(pv / step_v));
    if (it >= 7) begin
      i0 = 7; i1 = 7; wt = 0.0;
    end else begin
      i0 = it; i1 = it + 1; wt = (pt - real'(it) * step_t) / step_t;
    end
    if (iv >= 7) begin
      j0 = 7; j1 = 7; wv = 0.0;
    end else begin
      j0 = iv; j1 = iv + 1; wv = (pv - real'(iv) * step_v) / step_v;
    end
    a0 = leak_entry(i0, j0) * (1.0 - wv) + leak_entry(i0, j1) * wv;
    a1 = leak_entry(i1, j0) * (1.0 - wv) + leak_entry(i1, j1) * wv;
    return a0 * (1.0 - wt) + a1 * wt;
  endfunction

  always_comb begin
    for (int k = 0; k < NumCores; k++) activity_o[k] = 32'($rtoi(lead_q[HintLead-1][k] * 65536.0));
  end

  // ---- Hints -----------------------------------------------------------------------
  // A core announces the activity of the next interval as soon as it is drawn,
  // in slots of 1/15 of hint_full_i, rounded and clamped to the 4-bit pin. The
  // activity reaches the load HintLead cycles later, and a core in reset
  // drives zero.

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      real slots;
      slots = hint_full_i == 0 ? 0.0 : planned_q[k] * 15.0 * 16384.0 / real'(hint_full_i);
      if (!rst_ni)            hint_o[k] = '0;
      else if (slots >= 14.5) hint_o[k] = HintW'(15);
      else                    hint_o[k] = HintW'($rtoi(slots + 0.5));
    end
  end

  // ---- Plant -----------------------------------------------------------------------
  // Every cycle each core runs divider/16 x (16 - skip)/16 x (8 - throttle)/8
  // core cycles, counted in 1/2048 of a core cycle. The cycles are weighted
  // with the activity in force and again with the rail voltage times the
  // core supply, in 5 mV and 5/16 mV steps. At the broadcast the events of
  // the interval are drawn from the weighted cycles, and the interval's power
  // is the energy of exactly those events at the weighted voltage, plus the
  // leakage surface at the true temperature and mean VID. The activity drawn
  // at a broadcast comes into force HintLead cycles later, so the first
  // cycles of an interval still run at the activity of the one before.
  // A core on its LDO draws its current from the rail, so its leakage is
  // taken at its own mean supply and scaled by the rail over the core voltage.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncore_weighted_q <= '0;
      vid_sum_q         <= '0;
      supply_sum_q      <= '0;
      length_q          <= '0;
      random_q          <= seed_i | 64'd1;
      for (int k = 0; k < NumCores; k++) begin
        load_q[k]    <= 0.0;
        charged_q[k] <= 0.0;
        planned_q[k] <= real'(level_i[k / CoresPerCluster]) / 16384.0;
        for (int i = 0; i < HintLead; i++) lead_q[i][k] <= real'(level_i[k / CoresPerCluster]) / 16384.0;
        for (int e = 0; e < NumEvents; e++) carry_q[k][e] <= 0.0;
      end
      record_q         <= '0;
      sending_q        <= 1'b0;
      core_q           <= '0;
      beat_q           <= '0;
      tuser_q          <= '0;
      power_valid_o    <= 1'b0;
      power_o          <= '0;
      power_number_o   <= '0;
      interval_count_o <= '0;
      overruns_o       <= '0;
    end else begin
      real                       load [NumCores];
      real                       charged [NumCores];
      logic [63:0]               uncore_weighted;
      logic [NumRails-1:0][31:0] vid_sum;
      logic [NumCores-1:0][31:0] supply_sum;
      logic [31:0]               length;
      logic [63:0]               random;

      for (int k = 0; k < NumCores; k++) begin
        int unsigned c, increment, square;
        c         = k / CoresPerCluster;
        increment = int'(divider_i[c]) * (16 - int'(skip_i[c])) * (8 - int'(throttle_i[k]));
        square    = (int'(vid_i[c]) + VidOffset) * (int'(supply_i[k]) + 16 * VidOffset);
        load[k]       = load_q[k] + lead_q[HintLead-1][k] * real'(increment);
        charged[k]    = charged_q[k] + lead_q[HintLead-1][k] * real'(increment) * real'(square);
        supply_sum[k] = supply_sum_q[k] + 32'(supply_i[k]);
      end

      for (int k = 0; k < NumCores; k++) begin
        lead_q[0][k] <= planned_q[k];
        for (int i = 1; i < HintLead; i++) lead_q[i][k] <= lead_q[i-1][k];
      end
      uncore_weighted = uncore_weighted_q
                        + 64'((int'(vid_i[UncoreDomain]) + VidOffset) * (int'(vid_i[UncoreDomain]) + VidOffset));
      for (int d = 0; d < NumRails; d++) vid_sum[d] = vid_sum_q[d] + vid_i[d];
      length = length_q + 1;

      power_valid_o <= 1'b0;

      if (strobe_i) begin
        real seconds, celsius, energy, square_mean;
        real power [NumDomains];
        real cluster_common [NumClusters];
        logic [NumCores-1:0][RecordW-1:0] record;

        seconds = real'(length) * PeriodS;
        for (int d = 0; d < NumDomains; d++) power[d] = 0.0;

        // events and dynamic power
        for (int k = 0; k < NumCores; k++) begin
          real core_cycles;
          core_cycles = load[k] / real'(CycleScale);
          energy = 0.0;
          for (int e = 0; e < NumEvents; e++) begin
            real wanted;
            int  delta;
            wanted = real'(rate_i[e]) / 32768.0 * core_cycles + carry_q[k][e];
            if (wanted >= 4095.0) begin
              delta = 4095;
              carry_q[k][e] <= 0.0;
            end else begin
              delta = int'($floor(wanted));
              carry_q[k][e] <= wanted - real'(delta);
            end
            record[k][EventW*e +: EventW] = EventW'(delta);
            energy += real'(delta) * real'(coef_i[e]);
          end
          square_mean = load[k] <= 0.0 ? 0.0 : charged[k] / load[k] * VoltStep * VoltStep / 16.0;
          power[k / CoresPerCluster] += energy * square_mean / 1099511627776.0 / seconds;
        end
        power[UncoreDomain] = real'(uncore_dyn_i) / 1099511627776.0
                              * real'(uncore_weighted) * VoltStep * VoltStep / seconds;

        // leakage at the true temperature and the mean VID
        for (int d = 0; d < NumDomains; d++) begin
          real rail_vid;
          celsius  = real'($signed(temp_i[d])) / 65536.0;
          rail_vid = real'(vid_sum[d]) / real'(length);
          if (ldo_i && d != UncoreDomain) begin
            for (int k = d * CoresPerCluster; k < (d + 1) * CoresPerCluster; k++) begin
              real core_vid;
              core_vid = real'(supply_sum[k]) / real'(length) / 16.0;
              power[d] += leakage(celsius, core_vid) / real'(CoresPerCluster)
                          * (real'(VidOffset) + rail_vid) / (real'(VidOffset) + core_vid)
                          * real'(leak_scale_i[d]) / 4096.0;
            end
          end else begin
            power[d] += leakage(celsius, rail_vid) * real'(leak_scale_i[d]) / 4096.0;
          end
          power_o[d] <= 64'($rtoi(power[d] * 65536.0)) << 16;
        end
        power_valid_o    <= 1'b1;
        power_number_o   <= number_i;
        interval_count_o <= interval_count_o + 1;

        // activity of the next interval
        random = random_q;
        for (int c = 0; c < NumClusters; c++) begin
          cluster_common[c] = real'(cluster_noise_i) / 65536.0 * gaussian(random);
        end
        for (int k = 0; k < NumCores; k++) begin
          real factor;
          factor = 1.0 + cluster_common[k / CoresPerCluster] + real'(core_noise_i) / 65536.0 * gaussian(random);
          if (factor < 0.0) factor = 0.0;
          planned_q[k] <= real'(level_i[k / CoresPerCluster]) / 16384.0 * factor;
        end
        random_q <= random;

        // records of the interval, sent from the next cycle
        if (sending_q) overruns_o <= overruns_o + 1;
        record_q  <= record;
        sending_q <= 1'b1;
        core_q    <= '0;
        beat_q    <= '0;
        tuser_q   <= number_i;

        for (int k = 0; k < NumCores; k++) begin
          load_q[k]    <= 0.0;
          charged_q[k] <= 0.0;
        end
        uncore_weighted_q <= '0;
        vid_sum_q         <= '0;
        supply_sum_q      <= '0;
        length_q          <= '0;
      end else begin
        for (int k = 0; k < NumCores; k++) begin
          load_q[k]    <= load[k];
          charged_q[k] <= charged[k];
        end
        uncore_weighted_q <= uncore_weighted;
        vid_sum_q         <= vid_sum;
        supply_sum_q      <= supply_sum;
        length_q          <= length;

        if (sending_q && tlm_tready_i) begin
          if (beat_q == 2'd2) begin
            beat_q <= '0;
            core_q <= core_q + 1'b1;
            if (core_q == CoreIdxW'(NumCores - 1)) sending_q <= 1'b0;
          end else begin
            beat_q <= beat_q + 1'b1;
          end
        end
      end
    end
  end

  // ---- Telemetry -------------------------------------------------------------------

  assign tlm_tvalid_o = sending_q;
  assign tlm_tdata_o  = record_q[core_q][64*beat_q +: 64];
  assign tlm_tlast_o  = beat_q == 2'd2;
  assign tlm_tid_o    = core_q;
  assign tlm_tuser_o  = tuser_q;

  `PMC_ASSERT(BeatInRange, beat_q != 2'd3)

endmodule
