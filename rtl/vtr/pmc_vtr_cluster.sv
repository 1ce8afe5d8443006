// =============================================================================
// pmc_vtr_cluster.sv : trim window and decisions of one cluster
// =============================================================================

module pmc_vtr_cluster
  import pmc_pkg::MonCodeW;
  import pmc_pkg::TrimWindowW;
  import pmc_pkg::HoldoffW;
  import pmc_pkg::mon_code_t;
  import pmc_pkg::trim_t;
  import pmc_pkg::TrimCmdW;
  import pmc_pkg::TrimLowerBit;
  import pmc_pkg::TrimRaiseBit;
  import pmc_pkg::TrimBackoffBit;
  import pmc_pkg::TrimClearBit;
  import pmc_pkg::trim_cmd_e;
  import pmc_pkg::TrimKeep;
  import pmc_pkg::TrimLower;
  import pmc_pkg::TrimRaise;
  import pmc_pkg::TrimBackoff;
  import pmc_pkg::TrimClear;
  import pmc_pkg::vtr_cluster_t;
  import pmc_pkg::seq_trim_t;
  import pmc_pkg::vtr_window_t;
  import pmc_reg_pkg::VtrTargetReset;
  import pmc_reg_pkg::VtrWindowReset;
  import pmc_reg_pkg::VtrLowerLsb;
  import pmc_reg_pkg::VtrUpperLsb;
  import pmc_reg_pkg::VtrWindowLsb;
  import pmc_reg_pkg::VtrWindowMin;
  import pmc_reg_pkg::VtrWindowMax;
  import pmc_reg_pkg::VtrBackoffMin;
#(
    parameter  int unsigned MonitorsPerCluster = pmc_pkg::MonitorsPerCluster,
    localparam int unsigned CountW             = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input vtr_cluster_t                          cfg_i,
    input logic                                  strobe_i,
    input mon_code_t                             cluster_min_i,
    input logic         [MonitorsPerCluster-1:0] warning_i,
    input logic         [MonitorsPerCluster-1:0] emergency_i,
    input logic                                  droop_busy_i,
    input seq_trim_t                             seq_i,
    input logic                                  clear_i,
    input logic                                  transfer_ok_i,

    output trim_cmd_e              cmd_o,
    output vtr_window_t            window_o,
    output logic      [CountW-1:0] lowered_o,
    output logic      [CountW-1:0] raised_o,
    output logic      [CountW-1:0] backoffs_o
);

  `include "pmc_assert.svh"

  typedef logic [TrimWindowW-1:0] window_t;
  typedef logic [HoldoffW-1:0]    holdoff_t;
  typedef logic [CountW-1:0]      count_t;

  // The minimum pipeline runs two cycles behind the flags, so the first two
  // minima after a restart belong to codes that the quiet test never saw.
  localparam int unsigned LagCycles  = 2;
  localparam int unsigned LagW       = $clog2(LagCycles + 1);

  typedef logic [LagW-1:0] lag_t;

  localparam mon_code_t CodeMax     = '1;
  localparam mon_code_t LowerReset  = VtrTargetReset[VtrLowerLsb+:MonCodeW];
  localparam mon_code_t UpperReset  = VtrTargetReset[VtrUpperLsb+:MonCodeW];
  localparam window_t   WindowReset = VtrWindowReset[VtrWindowLsb+:TrimWindowW];

  // ===========================================================================
  // Cluster flags
  // ===========================================================================

  logic warning;
  logic emergency;
  logic warned_q;
  logic warning_edge;

  assign warning      = |warning_i;
  assign emergency    = |emergency_i;
  assign warning_edge = warning && !warned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warned_q <= 1'b0;
    end else begin
      warned_q <= warning;
    end
  end

  // ===========================================================================
  // Observation window
  // ===========================================================================

  window_t   count_d;
  window_t   count_q;
  window_t   count_next;
  window_t   window_d;
  window_t   window_q;
  mon_code_t minimum_d;
  mon_code_t minimum_q;
  mon_code_t window_minimum;
  mon_code_t lower_d;
  mon_code_t lower_q;
  mon_code_t upper_d;
  mon_code_t upper_q;
  lag_t      lag_d;
  lag_t      lag_q;
  logic      quiet;
  logic      window_end;
  logic      memory_step;
  logic      restart;
  logic      above_upper;
  logic      below_lower;

  assign count_next     = count_q + window_t'(1);
  assign window_minimum = (cluster_min_i < minimum_q) ? cluster_min_i : minimum_q;

  assign quiet          = cfg_i.enable && seq_i.settled && !droop_busy_i && !warning && !emergency;
  assign window_end     = quiet && strobe_i && (lag_q == '0) && (count_next == window_q);
  assign restart        = memory_step || !quiet || window_end;

  // both compares run beside the minimum rather than behind it
  assign above_upper    = (minimum_q > upper_q) && (cluster_min_i > upper_q);
  assign below_lower    = (minimum_q < lower_q) || (cluster_min_i < lower_q);

  always_comb begin
    lower_d   = lower_q;
    upper_d   = upper_q;
    window_d  = window_q;
    count_d   = count_q;
    minimum_d = minimum_q;
    lag_d     = lag_q;
    if (restart) begin
      count_d   = '0;
      minimum_d = CodeMax;
      lag_d     = lag_t'(LagCycles);
      lower_d   = cfg_i.lower;
      upper_d   = cfg_i.upper;
      window_d  = cfg_i.window;
    end else if (lag_q != '0) begin
      lag_d = lag_q - lag_t'(1);
    end else begin
      count_d   = strobe_i ? count_next : count_q;
      minimum_d = window_minimum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      minimum_q <= CodeMax;
      lag_q     <= lag_t'(LagCycles);
      lower_q   <= LowerReset;
      upper_q   <= UpperReset;
      window_q  <= WindowReset;
    end else begin
      count_q   <= count_d;
      minimum_q <= minimum_d;
      lag_q     <= lag_d;
      lower_q   <= lower_d;
      upper_q   <= upper_d;
      window_q  <= window_d;
    end
  end

  // ===========================================================================
  // Decisions and hold-off
  // ===========================================================================

  trim_cmd_e           cmd;
  logic [TrimCmdW-1:0] cmd_bits;
  logic                cmd_clear;
  logic                cmd_backoff;
  logic                cmd_lower;
  logic                cmd_raise;
  holdoff_t            holdoff_d;
  holdoff_t            holdoff_q;
  logic                may_lower;
  logic                may_raise;
  logic                window_lower;
  logic                window_raise;
  logic                window_transfer;
  logic                cmd_transfer;

  assign may_lower       = (seq_i.trim < cfg_i.limit) && (holdoff_q == '0);
  assign may_raise       = seq_i.trim != '0;
  assign memory_step     = quiet && seq_i.deeper && may_lower;
  assign window_lower    = window_end && above_upper && may_lower;
  assign window_raise    = window_end && below_lower && may_raise;
  assign window_transfer = window_end && !below_lower && transfer_ok_i && may_lower;

  // Each command bit is formed from its own condition, clear over back-off
  // over the window's lower and raise over the transfer and the memory step.
  // The clear and back-off bits must not depend on the window decision or
  // the memory, because pmc_seq drops a queued decrease on the back-off bit
  // in the same cycle. The raise and the transfer take m on opposite sides
  // of LOWER, so they never meet.
  assign cmd_clear    = !cfg_i.enable || emergency;
  assign cmd_backoff  = !cmd_clear && (warning_edge || (warning && seq_i.backoff_ack));
  assign cmd_lower    = !cmd_clear && !cmd_backoff &&
                        (window_lower || window_transfer || (memory_step && !window_raise));
  assign cmd_raise    = !cmd_clear && !cmd_backoff && !cmd_lower && window_raise;
  assign cmd_transfer = cmd_lower && !window_lower && window_transfer;

  always_comb begin
    cmd_bits                 = '0;
    cmd_bits[TrimLowerBit]   = cmd_lower;
    cmd_bits[TrimRaiseBit]   = cmd_raise;
    cmd_bits[TrimBackoffBit] = cmd_backoff;
    cmd_bits[TrimClearBit]   = cmd_clear;
  end

  assign cmd = trim_cmd_e'(cmd_bits);

  always_comb begin
    if (!cfg_i.enable) begin
      holdoff_d = '0;
    end else if (emergency || cmd_backoff) begin
      holdoff_d = cfg_i.holdoff;
    end else if (window_end && holdoff_q != '0) begin
      holdoff_d = holdoff_q - holdoff_t'(1);
    end else begin
      holdoff_d = holdoff_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q <= '0;
    end else begin
      holdoff_q <= holdoff_d;
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  function automatic count_t counted(count_t count, logic hit, logic clear);
    if (clear) begin
      return count_t'(hit);
    end else if (hit && count != '1) begin
      return count + count_t'(1);
    end
    return count;
  endfunction

  count_t lowered_q;
  count_t raised_q;
  count_t backoffs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lowered_q  <= '0;
      raised_q   <= '0;
      backoffs_q <= '0;
    end else begin
      lowered_q  <= counted(lowered_q, cmd_lower, clear_i);
      raised_q   <= counted(raised_q, cmd_raise, clear_i);
      backoffs_q <= counted(backoffs_q, cmd_backoff, clear_i);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cmd_o             = cmd;
  assign window_o.restart  = restart;
  assign window_o.take     = !restart && lag_q == '0;
  assign window_o.last     = window_end;
  assign window_o.lower    = cmd_lower;
  assign window_o.transfer = cmd_transfer;

  assign lowered_o  = lowered_q;
  assign raised_o   = raised_q;
  assign backoffs_o = backoffs_q;

  // B goes from the register block to pmc_seq, and the other fields to the
  // register block
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.backoff, seq_i.implied, seq_i.untrimmed, seq_i.memory};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(SettingsInRange, cfg_i.window >= window_t'(VtrWindowMin) &&
                               cfg_i.window <= window_t'(VtrWindowMax) &&
                               cfg_i.backoff >= trim_t'(VtrBackoffMin) &&
                               cfg_i.lower <= cfg_i.upper)
  `PMC_ASSERT(CommandLegal, cmd inside {TrimKeep, TrimLower, TrimRaise, TrimBackoff, TrimClear})
  `PMC_ASSERT(ClearWhenOffOrEmergency, (cmd == TrimClear) == (!cfg_i.enable || emergency))
  `PMC_ASSERT(BackoffOnWarning, (cmd == TrimBackoff) == (cfg_i.enable && !emergency && warning &&
                                                         (!warned_q || seq_i.backoff_ack)))
  `PMC_ASSERT(LowerAtWindowEnd, cmd != TrimLower || (holdoff_q == '0 && seq_i.trim < cfg_i.limit &&
                                                     ((window_end && window_minimum > upper_q) ||
                                                      (window_end && window_minimum >= lower_q &&
                                                       transfer_ok_i) ||
                                                      (quiet && seq_i.deeper))))
  `PMC_ASSERT(TransferAtWindowEnd, !window_o.transfer || (cmd == TrimLower && window_end &&
                                                          transfer_ok_i &&
                                                          window_minimum >= lower_q &&
                                                          window_minimum <= upper_q))
  `PMC_ASSERT(TransferInBand, !(window_end && transfer_ok_i && may_lower &&
                                window_minimum >= lower_q && window_minimum <= upper_q) ||
                               window_o.transfer)
  `PMC_ASSERT(WindowLastSettled, !window_o.last || (cfg_i.enable && seq_i.settled))
  `PMC_ASSERT(WindowFlags, (!window_o.last || window_o.restart) &&
                           (!window_o.take || !window_o.restart) &&
                           window_o.lower == (cmd == TrimLower))
  `PMC_ASSERT(RaiseAtWindowEnd, cmd != TrimRaise || (window_end && seq_i.trim != '0 &&
                                                     window_minimum < lower_q))
  `PMC_ASSERT(KeepInWindow, !quiet || window_end || memory_step || cmd == TrimKeep)
  `PMC_ASSERT(CountInWindow, count_q < window_q && window_q >= window_t'(VtrWindowMin) &&
                             window_q <= window_t'(VtrWindowMax))
  `PMC_ASSERT(TargetsOrdered, lower_q <= upper_q)
  `PMC_ASSERT(QuietHoldoffOff, cfg_i.enable || holdoff_d == '0)

  // concurrent forms
  `PMC_ASSERT(LagHoldsMinimum, lag_q == '0 || (count_q == '0 && minimum_q == CodeMax))
  `PMC_ASSERT_SEQ(WindowRestarts, restart |=> count_q == '0 && minimum_q == CodeMax &&
                                  lag_q == lag_t'(LagCycles))
  `PMC_ASSERT_SEQ(HoldoffLoads, cfg_i.enable && (emergency || cmd == TrimBackoff) |=>
                                holdoff_q == $past(cfg_i.holdoff))
  `PMC_ASSERT_SEQ(HoldoffCountsDown, window_end && holdoff_q != '0 |=>
                                     holdoff_q == $past(holdoff_q) - holdoff_t'(1))
  `PMC_ASSERT_SEQ(CountsLowered, cmd == TrimLower && !clear_i && lowered_q != '1 |=>
                                 lowered_q == $past(lowered_q) + count_t'(1))
  `PMC_ASSERT_SEQ(CountsRaised, cmd == TrimRaise && !clear_i && raised_q != '1 |=>
                                raised_q == $past(raised_q) + count_t'(1))
  `PMC_ASSERT_SEQ(CountsBackoffs, cmd == TrimBackoff && !clear_i && backoffs_q != '1 |=>
                                  backoffs_q == $past(backoffs_q) + count_t'(1))
  `PMC_ASSERT_SEQ(ClearCountsAfter, clear_i |=> lowered_q == count_t'($past(cmd == TrimLower)) &&
                                    raised_q == count_t'($past(cmd == TrimRaise)) &&
                                    backoffs_q == count_t'($past(cmd == TrimBackoff)))

endmodule
