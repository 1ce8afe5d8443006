// =============================================================================
// pmc_evt.sv : telemetry record ingest and checks
// =============================================================================

module pmc_evt
  import pmc_pkg::*;
  import pmc_evt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // telemetry stream
    input  logic                    tlm_tvalid_i,
    output logic                    tlm_tready_o,
    input  logic [            63:0] tlm_tdata_i,
    input  logic                    tlm_tlast_i,
    input  logic [    CoreIdxW-1:0] tlm_tid_i,
    input  logic [IntervalNumW-1:0] tlm_tuser_i,

    input timebase_t timebase_i,

    // records toward the estimator
    output logic    record_valid_o,
    input  logic    record_ready_i,
    output record_t record_o,

    input  logic        clear_i,
    output evt_status_t status_o
);

  `include "pmc_assert.svh"

  localparam status_count_t CountMax = '1;

  // ===========================================================================
  // Framer
  // ===========================================================================

  frame_state_e                 state_d;
  frame_state_e                 state_q;
  logic          [CoreIdxW-1:0] core_q;
  interval_num_t                number_q;
  logic          [        63:0] beat0_q;
  logic          [        63:0] beat1_q;

  logic                         beat;
  logic                         mismatch;
  logic                         malformed;
  logic                         complete;
  logic                         fifo_full;

  assign tlm_tready_o = rst_ni && !fifo_full;
  assign beat = tlm_tvalid_i && tlm_tready_o;
  assign mismatch = (tlm_tid_i != core_q) || (tlm_tuser_i != number_q);

  always_comb begin
    state_d   = state_q;
    malformed = 1'b0;
    complete  = 1'b0;
    if (beat) begin
      unique case (state_q)
        FrameBeat0: begin
          if (tlm_tlast_i) begin
            malformed = 1'b1;
          end else begin
            state_d = FrameBeat1;
          end
        end
        FrameBeat1: begin
          if (tlm_tlast_i || mismatch) begin
            malformed = 1'b1;
            state_d   = tlm_tlast_i ? FrameBeat0 : FrameDiscard;
          end else begin
            state_d = FrameBeat2;
          end
        end
        FrameBeat2: begin
          if (!tlm_tlast_i || mismatch) begin
            malformed = 1'b1;
            state_d   = tlm_tlast_i ? FrameBeat0 : FrameDiscard;
          end else begin
            complete = 1'b1;
            state_d  = FrameBeat0;
          end
        end
        default: begin
          if (tlm_tlast_i) begin
            state_d = FrameBeat0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrameBeat0;
    end else begin
      state_q <= state_d;
    end
  end

  // beat data, no reset
  always_ff @(posedge clk_i) begin
    if (beat && state_q == FrameBeat0) begin
      core_q   <= tlm_tid_i;
      number_q <= tlm_tuser_i;
      beat0_q  <= tlm_tdata_i;
    end
    if (beat && state_q == FrameBeat1) begin
      beat1_q <= tlm_tdata_i;
    end
  end

  // ===========================================================================
  // Classification
  // ===========================================================================

  interval_num_t                                  collecting_d;
  interval_num_t                                  collecting_q;
  logic                                           collect_valid_q;
  logic          [NumCores-1:0]                   received_d;
  logic          [NumCores-1:0]                   received_q;
  logic          [NumCores-1:0][IntervalNumW-1:0] last_number_q;
  logic          [NumCores-1:0]                   last_valid_q;
  logic          [NumCores-1:0]                   stale_d;
  logic          [NumCores-1:0]                   stale_q;

  interval_num_t                                  distance;
  logic                                           accept;
  logic                                           duplicate;
  logic                                           late;
  logic                                           gap;
  logic                                           close;

  assign distance = number_q - collecting_q;
  assign accept = complete && collect_valid_q && distance == '0 && !received_q[core_q];
  assign duplicate = complete && collect_valid_q && distance == '0 && received_q[core_q];
  assign late = complete && (!collect_valid_q || distance != '0);
  assign gap = accept && last_valid_q[core_q] &&
      (number_q != last_number_q[core_q] + interval_num_t'(1));

  // a collection closes at every boundary once one has started
  assign close = timebase_i.boundary && collect_valid_q;

  always_comb begin
    received_d   = received_q;
    stale_d      = stale_q;
    collecting_d = collecting_q;
    if (accept) begin
      received_d[core_q] = 1'b1;
    end
    if (close) begin
      stale_d = ~received_d;
    end
    if (timebase_i.boundary) begin
      received_d   = '0;
      collecting_d = timebase_i.number;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collecting_q    <= '0;
      collect_valid_q <= 1'b0;
      received_q      <= '0;
      stale_q         <= '0;
      last_number_q   <= '0;
      last_valid_q    <= '0;
    end else begin
      collecting_q <= collecting_d;
      received_q   <= received_d;
      stale_q      <= stale_d;
      if (timebase_i.boundary) begin
        collect_valid_q <= 1'b1;
      end
      if (accept) begin
        last_number_q[core_q] <= number_q;
        last_valid_q[core_q]  <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record FIFO
  // ===========================================================================

  record_t push_record;
  logic    fifo_in_ready;
  logic    fifo_empty;

  assign push_record.core   = core_q;
  assign push_record.number = number_q;
  assign push_record.delta  = {tlm_tdata_i, beat1_q, beat0_q};

  pmc_fifo #(
      .Depth(RecordFifoDepth),
      .Width($bits(record_t))
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_record),
      .out_valid_o(record_valid_o),
      .out_ready_i(record_ready_i),
      .out_data_o (record_o),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // ===========================================================================
  // Counters and events
  // ===========================================================================

  status_count_t accepted_q;
  status_count_t duplicate_q;
  status_count_t late_q;
  status_count_t gap_q;
  status_count_t malformed_q;
  logic          error_event_q;
  logic          gap_event_q;
  logic          stale_event_q;

  function automatic status_count_t count_next(status_count_t count, logic clear, logic inc);
    status_count_t base;
    base = clear ? '0 : count;
    return (inc && base != CountMax) ? base + status_count_t'(1) : base;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q    <= '0;
      duplicate_q   <= '0;
      late_q        <= '0;
      gap_q         <= '0;
      malformed_q   <= '0;
      error_event_q <= 1'b0;
      gap_event_q   <= 1'b0;
      stale_event_q <= 1'b0;
    end else begin
      accepted_q    <= count_next(accepted_q, clear_i, accept);
      duplicate_q   <= count_next(duplicate_q, clear_i, duplicate);
      late_q        <= count_next(late_q, clear_i, late);
      gap_q         <= count_next(gap_q, clear_i, gap);
      malformed_q   <= count_next(malformed_q, clear_i, malformed);
      error_event_q <= duplicate || late || malformed;
      gap_event_q   <= gap;
      stale_event_q <= close && ((stale_d & ~stale_q) != '0);
    end
  end

  assign status_o.collecting  = collecting_q;
  assign status_o.accepted    = accepted_q;
  assign status_o.duplicate   = duplicate_q;
  assign status_o.late        = late_q;
  assign status_o.gap         = gap_q;
  assign status_o.malformed   = malformed_q;
  assign status_o.stale       = stale_q;
  assign status_o.error_event = error_event_q;
  assign status_o.gap_event   = gap_event_q;
  assign status_o.stale_event = stale_event_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(PushFits, !accept || fifo_in_ready)
  `PMC_ASSERT(OneClass, $onehot0({accept, duplicate, late, malformed}))
  `PMC_ASSERT(ReadyOnlyWhenRoom, !tlm_tready_o || !fifo_full)
  `PMC_ASSERT_SEQ(RecordHeld, record_valid_o && !record_ready_i |=> record_valid_o && $stable
                              (record_o))
  `PMC_ASSERT_SEQ(StreamHeld, tlm_tvalid_i && !tlm_tready_o |=> tlm_tvalid_i)
  `PMC_ASSERT_KNOWN(ReadyKnown, tlm_tready_o)
  `PMC_COVER(MalformedSeen, malformed)
  `PMC_COVER(GapSeen, gap)

  // tick and thermal strobes are not used here
  logic unused_inputs;
  assign unused_inputs = ^{fifo_empty, timebase_i.tick, timebase_i.thermal};

endmodule
