// =============================================================================
// pmc_didt_plant.sv : cluster rails, core issue and monitor codes
// =============================================================================

module pmc_didt_plant
  import pmc_pkg::*;
#(
  parameter int unsigned HintLead = 4
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // rail set-up, sampled while in reset
  input  logic [15:0]                            resonance_cycles_i,

  // issue-rate hints at the core pins and the droop response in force
  input  logic [NumCores-1:0][HintW-1:0]         hint_i,
  input  logic [NumClusters-1:0][SkipW-1:0]      skip_i,
  input  logic [NumCores-1:0][ThrottleW-1:0]     throttle_i,

  // monitor codes from the cluster voltages
  output logic [NumMonitors-1:0][MonCodeW-1:0]   mon_code_o,

  // figures over the cycles with measure_i high
  input  logic                                   measure_i,
  input  logic [MonCodeW-1:0]                    emergency_code_i,
  input  logic [31:0]                            settle_cycles_i,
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
  output logic [NumClusters-1:0][31:0]           issue_rise_o
);

  `include "pmc_assert.svh"

  // ---- Rail parameters ---------------------------------------------------------
  // Each cluster is fed from the package node through R and L into its own die
  // capacitance C, and draws its load current from C. The cluster stage keeps
  // Z0 = sqrt(L/C) at 3 mOhm and Q = Z0/R at 3 for any resonance, so with T0
  // the resonance period (resonance_cycles_i x 2.5 ns) and w0 = 2 pi / T0:
  //
  //   L = Z0 / w0     C = 1 / (w0 Z0)     R = Z0 / Q
  //
  //   T0 cycles    f0         L          C          R
  //   10           40 MHz     11.9 pH    1.33 uF    1.00 mOhm
  //   20           20 MHz     23.9 pH    2.65 uF    1.00 mOhm
  //   40           10 MHz     47.7 pH    5.31 uF    1.00 mOhm
  //
  // The package stage is shared by the eight clusters and built the same way
  // from the regulator at VoltNominal: 150 cycles (2.67 MHz), Z0 0.1 mOhm,
  // Q 1.5, so L = 5.97 pH, C = 597 uF and R = 66.7 uOhm. An idle cluster
  // draws 6 A and sits at -9 mV. A full step of one cluster adds 24 A, which
  // settles at -35 mV and, with nothing throttled, first rings down to about
  // -87 mV. With all eight at full issue the package adds 16 mV of IR drop and
  // a slower droop of its own.

  localparam real         PeriodS        = 2.5e-9;
  localparam real         TwoPi          = 6.283185307179586;
  localparam real         VoltNominal    = 0.80;

  localparam real         ClusterZ0      = 3.0e-3;
  localparam real         ClusterQ       = 3.0;
  localparam real         PackageZ0      = 0.1e-3;
  localparam real         PackageQ       = 1.5;
  localparam real         PackageCycles  = 150.0;

  localparam real         IdleCurrent    = 6.0;
  localparam real         SlotCurrent    = 0.2;

  localparam real         CodeBase       = 160.0;
  localparam real         CodePerVolt    = 1000.0;

  localparam int unsigned SubSteps       = 32;
  localparam real         StepS          = PeriodS / SubSteps;

  // ---- State -------------------------------------------------------------------

  real                                  inductance_q, capacitance_q, resistance_q;
  real                                  package_inductance_q, package_capacitance_q, package_resistance_q;
  real                                  current_q [NumClusters];
  real                                  volt_q    [NumClusters];
  real                                  package_current_q, package_volt_q;

  logic [HintLead-1:0][NumCores-1:0][HintW-1:0] lead_q;
  logic [NumCores-1:0][HintW-1:0]       wanted_previous_q;
  logic [NumClusters-1:0]               crossed_q;
  logic [NumClusters-1:0]               droop_seen_q;
  int unsigned                          issued_previous_q [NumClusters];
  logic [31:0]                          cycle_q;
  int                                   trace_file;

  // ---- Helpers -----------------------------------------------------------------

  // fixed per-monitor spread of -3 to +3 codes
  function automatic int spread(int unsigned monitor);
    return int'((monitor * 5) % 7) - 3;
  endfunction

  function automatic logic [MonCodeW-1:0] code_of(real volt, int unsigned monitor);
    real code;
    code = CodeBase + CodePerVolt * (volt - VoltNominal) + real'(spread(monitor));
    if (code < 0.0) return '0;
    if (code > 255.0) return '1;
    return MonCodeW'($rtoi(code + 0.5));
  endfunction

  always_comb begin
    for (int m = 0; m < NumMonitors; m++) begin
      mon_code_o[m] = code_of(volt_q[m / (NumMonitors / NumClusters)], m);
    end
  end

  initial begin
    string name;
    trace_file = 0;
    if ($value$plusargs("didt_trace=%s", name)) trace_file = $fopen(name, "w");
  end

  // ---- Plant -------------------------------------------------------------------
  // The wanted issue of a core in cycle t is its hint pin of cycle t - HintLead.
  // A throttle n passes (8 - n)/8 of it and a skip ratio s passes (16 - s)/16,
  // so the issue is exact in 1/128 slot and every figure below is an integer.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      real w0, package_w0, total;
      w0 = TwoPi / (real'(resonance_cycles_i) * PeriodS);
      package_w0 = TwoPi / (PackageCycles * PeriodS);
      inductance_q          <= ClusterZ0 / w0;
      capacitance_q         <= 1.0 / (w0 * ClusterZ0);
      resistance_q          <= ClusterZ0 / ClusterQ;
      package_inductance_q  <= PackageZ0 / package_w0;
      package_capacitance_q <= 1.0 / (package_w0 * PackageZ0);
      package_resistance_q  <= PackageZ0 / PackageQ;

      // start at the idle operating point
      total = IdleCurrent * NumClusters;
      package_current_q <= total;
      package_volt_q    <= VoltNominal - total * PackageZ0 / PackageQ;
      for (int c = 0; c < NumClusters; c++) begin
        current_q[c] <= IdleCurrent;
        volt_q[c]    <= VoltNominal - total * PackageZ0 / PackageQ - IdleCurrent * ClusterZ0 / ClusterQ;
      end

      lead_q             <= '0;
      wanted_previous_q  <= '0;
      cycle_q            <= '0;
      lowest_uv_o        <= '0;
      lowest_code_o      <= '1;
      emergency_cycles_o <= '0;
      emergency_any_o    <= '0;
      wanted_o           <= '0;
      withheld_o         <= '0;
      rise_throttle_o    <= '0;
      rise_skip_o        <= '0;
      rise_seen_o        <= '0;
      rise_cycle_o       <= '0;
      crossings_o        <= '0;
      first_crossing_o   <= '1;
      late_crossings_o   <= '0;
      issue_rise_o       <= '0;
      crossed_q          <= '0;
      droop_seen_q       <= '0;
      for (int c = 0; c < NumClusters; c++) issued_previous_q[c] <= 0;
    end else begin
      real                           load [NumClusters];
      real                           current [NumClusters];
      real                           volt [NumClusters];
      real                           package_current, package_volt, drawn;
      logic [NumCores-1:0][HintW-1:0] wanted;
      int unsigned                   wanted_sum [NumClusters];
      int unsigned                   withheld_sum [NumClusters];

      // issue of the cycle
      wanted = lead_q[HintLead-1];
      for (int c = 0; c < NumClusters; c++) begin
        wanted_sum[c]   = 0;
        withheld_sum[c] = 0;
      end
      for (int k = 0; k < NumCores; k++) begin
        int unsigned c, issued;
        c      = k / CoresPerCluster;
        issued = int'(wanted[k]) * (8 - int'(throttle_i[k])) * (16 - int'(skip_i[c]));
        wanted_sum[c]   += 128 * int'(wanted[k]);
        withheld_sum[c] += 128 * int'(wanted[k]) - issued;
      end
      for (int c = 0; c < NumClusters; c++) begin
        load[c] = IdleCurrent + SlotCurrent * real'(wanted_sum[c] - withheld_sum[c]) / 128.0;
      end

      // rails over the cycle, semi-implicit Euler
      package_current = package_current_q;
      package_volt    = package_volt_q;
      for (int c = 0; c < NumClusters; c++) begin
        current[c] = current_q[c];
        volt[c]    = volt_q[c];
      end
      for (int s = 0; s < SubSteps; s++) begin
        package_current += StepS * (VoltNominal - package_volt - package_resistance_q * package_current)
                           / package_inductance_q;
        drawn = 0.0;
        for (int c = 0; c < NumClusters; c++) begin
          current[c] += StepS * (package_volt - volt[c] - resistance_q * current[c]) / inductance_q;
          drawn      += current[c];
        end
        package_volt += StepS * (package_current - drawn) / package_capacitance_q;
        for (int c = 0; c < NumClusters; c++) begin
          volt[c] += StepS * (current[c] - load[c]) / capacitance_q;
        end
      end
      package_current_q <= package_current;
      package_volt_q    <= package_volt;
      for (int c = 0; c < NumClusters; c++) begin
        current_q[c] <= current[c];
        volt_q[c]    <= volt[c];
      end

      lead_q            <= {lead_q[HintLead-2:0], hint_i};
      wanted_previous_q <= wanted;

      // figures of the window
      if (measure_i) begin
        logic any_crossed;
        any_crossed = 1'b0;
        cycle_q <= cycle_q + 1;
        for (int c = 0; c < NumClusters; c++) begin
          int                  deviation;
          logic [MonCodeW-1:0] lowest;
          logic                crossed;
          deviation = $rtoi((volt[c] - VoltNominal) * 1.0e6);
          lowest    = '1;
          for (int m = c * 16; m < c * 16 + 16; m++) begin
            logic [MonCodeW-1:0] code;
            code = code_of(volt[c], m);
            if (code < lowest) lowest = code;
          end
          crossed = lowest <= emergency_code_i;
          if (cycle_q == 0 || $signed(deviation) < $signed(lowest_uv_o[c])) lowest_uv_o[c] <= deviation;
          if (lowest < lowest_code_o[c]) lowest_code_o[c] <= lowest;
          if (crossed) emergency_cycles_o[c] <= emergency_cycles_o[c] + 1;
          any_crossed |= crossed;

          // crossings counted at their first cycle, and after settle_cycles_i from the first one
          crossed_q[c] <= crossed;
          if (crossed && !crossed_q[c]) begin
            crossings_o[c] <= crossings_o[c] + 1;
            if (!droop_seen_q[c]) first_crossing_o[c] <= cycle_q;
            if (droop_seen_q[c] && cycle_q >= first_crossing_o[c] + settle_cycles_i) begin
              late_crossings_o[c] <= late_crossings_o[c] + 1;
            end
          end

          // largest one-cycle rise of the issue let through, in 1/128 slot, from the first crossing on
          issued_previous_q[c] <= wanted_sum[c] - withheld_sum[c];
          if (droop_seen_q[c] && wanted_sum[c] - withheld_sum[c] > issued_previous_q[c] &&
              wanted_sum[c] - withheld_sum[c] - issued_previous_q[c] > issue_rise_o[c]) begin
            issue_rise_o[c] <= wanted_sum[c] - withheld_sum[c] - issued_previous_q[c];
          end
          if (crossed) droop_seen_q[c] <= 1'b1;
          wanted_o[c]   <= wanted_o[c] + wanted_sum[c];
          withheld_o[c] <= withheld_o[c] + withheld_sum[c];

          // response in force in the first cycle of the rise
          if (!rise_seen_o[c] && wanted[c * CoresPerCluster] > wanted_previous_q[c * CoresPerCluster]) begin
            rise_seen_o[c]     <= 1'b1;
            rise_throttle_o[c] <= throttle_i[c * CoresPerCluster];
            rise_skip_o[c]     <= skip_i[c];
            rise_cycle_o[c]    <= cycle_q;
          end
        end

        if (any_crossed) emergency_any_o <= emergency_any_o + 1;

        if (trace_file != 0) begin
          $fwrite(trace_file, "%0d", cycle_q);
          for (int c = 0; c < NumClusters; c++) begin
            $fwrite(trace_file, " %0d %0d %0d %0d %.3f", wanted_sum[c] / 128,
                    (wanted_sum[c] - withheld_sum[c]) / 128, skip_i[c], throttle_i[c * CoresPerCluster],
                    (volt[c] - VoltNominal) * 1000.0);
          end
          $fwrite(trace_file, "\n");
        end
      end
    end
  end

  // ---- Checks ------------------------------------------------------------------

  logic rails_in_range;

  always_comb begin
    rails_in_range = 1'b1;
    for (int c = 0; c < NumClusters; c++) begin
      if (!(volt_q[c] > 0.5 * VoltNominal && volt_q[c] < 1.5 * VoltNominal)) rails_in_range = 1'b0;
    end
  end

  `PMC_ASSERT(RailsInRange, rails_in_range)
  `PMC_ASSERT_INIT(LeadOfTwoOrMore, HintLead >= 2)

endmodule
