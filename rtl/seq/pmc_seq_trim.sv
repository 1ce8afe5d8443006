// =============================================================================
// pmc_seq_trim.sv : trim register and trim memory of one domain
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq_trim
  import pmc_pkg::*;
#(
    parameter int unsigned Entries = PstateEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration
    input logic  enable_i,
    input trim_t limit_i,
    input trim_t backoff_i,

    // decision of pmc_vtr
    input trim_cmd_e cmd_i,

    // domain state
    input logic       zero_i,
    input logic       forget_i,
    input logic       settled_i,
    input logic       move_i,
    input logic       faster_i,
    input entry_idx_t goal_entry_i,
    input vid_t       goal_vid_i,
    input vid_t       move_vid_i,
    input vid_t       high_i,

    output trim_t trim_o,
    output logic  backoff_o,
    output logic  deeper_o,
    output trim_t memory_o
);

  localparam int unsigned WideW = VidW + 2;

  typedef logic signed [WideW-1:0] wide_t;

  trim_t trim_q;

  // ===========================================================================
  // Transition rule
  // ===========================================================================

  // A move to a slower entry keeps the rail where it is unless the new
  // entry's untrimmed VID is below it.
  wide_t drop;
  wide_t carried;
  trim_t base;
  vid_t  base_vid;

  assign drop    = wide_t'(goal_vid_i) - wide_t'(move_vid_i);
  assign carried = wide_t'(trim_q) - drop;

  always_comb begin
    base     = trim_q;
    base_vid = goal_vid_i;
    if (move_i) begin
      base_vid = move_vid_i;
      if (faster_i || carried <= 0) begin
        base = '0;
      end else begin
        base = trim_t'(carried);
      end
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================

  // The back-off puts the rail B steps above the high end of its range and
  // takes at least one step, so that a persisting warning reaches the
  // untrimmed VID whatever the range holds.
  wide_t backoff_level;
  trim_t backoff_trim;

  assign backoff_level = wide_t'(base_vid) - wide_t'(high_i) - wide_t'(backoff_i);

  always_comb begin
    backoff_trim = '0;
    if (base != '0) begin
      backoff_trim = base - trim_t'(1);
      if (backoff_level <= 0) begin
        backoff_trim = '0;
      end else if (backoff_level < wide_t'(backoff_trim)) begin
        backoff_trim = trim_t'(backoff_level);
      end
    end
  end

  trim_t trim_d;
  trim_t lower_trim;
  trim_t raise_trim;
  logic  lower_ok;

  assign lower_ok   = settled_i && !move_i && trim_q < limit_i && vid_t'(trim_q) < goal_vid_i;
  assign lower_trim = lower_ok ? trim_q + trim_t'(1) : base;
  assign raise_trim = (base != '0) ? base - trim_t'(1) : '0;

  // The items follow the priority of pmc_vtr and each reads its own command
  // bit, so the back-off and the clear never wait for the window bits. The
  // case is priority rather than unique because the command is not one-hot
  // before reset. CommandOneHot checks it after reset.
  always_comb begin
    trim_d = base;
    priority case (1'b1)
      cmd_i[TrimClearBit]:   trim_d = '0;
      cmd_i[TrimBackoffBit]: trim_d = backoff_trim;
      cmd_i[TrimLowerBit]:   trim_d = lower_trim;
      cmd_i[TrimRaiseBit]:   trim_d = raise_trim;
      default: ;
    endcase
    if (!enable_i || zero_i) begin
      trim_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= '0;
    end else begin
      trim_q <= trim_d;
    end
  end

  assign trim_o    = trim_q;
  assign backoff_o = enable_i && !zero_i && cmd_i[TrimBackoffBit];

  // ===========================================================================
  // Trim memory
  // ===========================================================================

  trim_t [Entries-1:0] memory_d;
  trim_t [Entries-1:0] memory_q;
  trim_t               memory_goal;
  logic                deeper;
  logic                forget;
  logic                fall;
  logic                remember;

  assign memory_goal = memory_q[goal_entry_i];
  assign deeper      = memory_goal > trim_q;

  // The fall of t is decoded beside trim_d from the same terms, so that the
  // command bits, which arrive late from pmc_vtr, select the write of the
  // memory without a compare behind trim_d.
  always_comb begin
    fall = base < trim_q;
    priority case (1'b1)
      cmd_i[TrimClearBit]:   fall = trim_q != '0;
      cmd_i[TrimBackoffBit]: fall = backoff_trim < trim_q;
      cmd_i[TrimLowerBit]:   fall = lower_trim < trim_q;
      cmd_i[TrimRaiseBit]:   fall = raise_trim < trim_q;
      default: ;
    endcase
    if (!enable_i || zero_i) begin
      fall = trim_q != '0;
    end
  end

  assign forget   = !enable_i || cmd_i[TrimClearBit] || cmd_i[TrimBackoffBit] || forget_i;
  assign remember = settled_i && (!deeper || fall);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      memory_d[e] = memory_q[e];
      if (forget) begin
        memory_d[e] = '0;
      end else if (remember && goal_entry_i == entry_idx_t'(e)) begin
        memory_d[e] = trim_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      memory_q <= '0;
    end else begin
      memory_q <= memory_d;
    end
  end

  assign deeper_o = deeper;
  assign memory_o = memory_goal;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(CommandOneHot, cmd_i inside {TrimKeep, TrimLower, TrimRaise, TrimBackoff, TrimClear})
  `PMC_ASSERT(TrimOffIsZero, (enable_i && !zero_i) || trim_d == '0)
  `PMC_ASSERT(
      LowerOneStep,
      !(cmd_i == TrimLower && !move_i) || {1'b0, trim_d} <= {1'b0, trim_q} + (TrimW + 1)'(1))
  `PMC_ASSERT(LowerNeedsSettled, trim_d <= trim_q || (settled_i && !move_i && cmd_i == TrimLower))
  `PMC_ASSERT(TrimWithinLimit, trim_q <= limit_i)
  `PMC_ASSERT(MoveNeverLowersRail, !move_i || trim_d <= base)
  `PMC_ASSERT(BackoffSteps, !(cmd_i == TrimBackoff) || trim_d == '0 || trim_d < base)
  `PMC_ASSERT(FallMatchesTrim, fall == (trim_d < trim_q))
  `PMC_ASSERT(DeeperIsMemoryAboveTrim, deeper_o == (memory_o > trim_o))
  `PMC_ASSERT(MemoryOffIsZero, enable_i || memory_d == '0)
  `PMC_ASSERT(ClimbOneStep, !deeper || move_i || {1'b0, trim_d} <= {1'b0, trim_q} + (TrimW + 1)'(1))

  for (genvar e = 0; e < Entries; e++) begin : g_memory_check
    `PMC_ASSERT(MemoryWithinLimit, !enable_i || memory_q[e] <= limit_i)
  end

endmodule
