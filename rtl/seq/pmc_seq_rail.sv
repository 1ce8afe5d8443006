// =============================================================================
// pmc_seq_rail.sv : rail handshake, range and trim in force of one domain
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq_rail
  import pmc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input timeout_t ack_timeout_i,
    input timeout_t ready_timeout_i,

    // new request
    input logic  issue_i,
    input vid_t  issue_vid_i,
    input vsq_t  issue_vsq_i,
    input vinv_t issue_vinv_i,
    input trim_t issue_trim_i,
    input logic  backoff_i,
    input logic  drop_i,

    // bank flip onto a row at the collapsed VID
    input logic  flip_i,
    input vid_t  flip_vid_i,
    input vsq_t  flip_vsq_i,
    input vinv_t flip_vinv_i,

    // regulator
    input  logic accept_i,
    input  logic ready_i,
    input  logic ack_i,
    input  tag_t ack_tag_i,
    output logic bad_o,

    // queued and accepted requests
    output logic  queued_o,
    output vid_t  queued_vid_o,
    output trim_t queued_trim_o,
    output logic  queued_backoff_o,
    output logic  queued_decrease_o,
    output tag_t  tag_o,
    output logic  open_o,
    output logic  wait_o,
    output logic  backoff_ack_o,

    // range
    output vid_t  vid_low_o,
    output vsq_t  vsq_low_o,
    output vinv_t vinv_low_o,
    output vid_t  vid_high_o,
    output vsq_t  vsq_high_o,
    output vinv_t vinv_high_o,
    output trim_t force_o,
    output logic  falling_o,

    // errors
    input  logic [1:0] error_clear_i,
    output logic       err_ack_o,
    output logic       err_ready_o,
    output logic       fire_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic     rail_queued_q;
  vid_t     rail_vid_q;
  vsq_t     rail_vsq_q;
  vinv_t    rail_vinv_q;
  trim_t    rail_trim_q;
  logic     rail_backoff_q;
  logic     rail_decrease_q;
  logic     rail_open_q;
  logic     rail_wait_q;
  logic     rail_noack_q;
  vid_t     accepted_vid_q;
  vsq_t     accepted_vsq_q;
  vinv_t    accepted_vinv_q;
  trim_t    accepted_trim_q;
  logic     accepted_backoff_q;
  tag_t     tag_next_q;
  tag_t     tag_newest_q;
  timeout_t ack_timer_q;
  timeout_t ready_timer_q;

  vid_t     vid_low_q;
  vsq_t     vsq_low_q;
  vinv_t    vinv_low_q;
  vid_t     vid_high_q;
  vsq_t     vsq_high_q;
  vinv_t    vinv_high_q;
  trim_t    force_q;
  logic     falling_q;

  logic     err_ack_q;
  logic     err_ready_q;

  // ===========================================================================
  // Acknowledge and timeouts
  // ===========================================================================

  logic     rail_match;
  timeout_t ack_limit;
  timeout_t ready_limit;
  logic     ack_fire;
  logic     ready_fire;

  assign rail_match = ack_i && rail_open_q && (ack_tag_i == tag_newest_q);
  assign bad_o = ack_i && !rail_match;

  assign ack_limit = (ack_timeout_i == '0) ? timeout_t'(1) : ack_timeout_i;
  assign ready_limit = (ready_timeout_i == '0) ? timeout_t'(1) : ready_timeout_i;

  assign ack_fire = rail_wait_q && !rail_match && (ack_timer_q >= ack_limit);
  assign ready_fire  = rail_queued_q && !ready_i && !rail_noack_q &&
                       (ready_timer_q + timeout_t'(1) >= ready_limit);

  function automatic timeout_t bump(timeout_t value);
    return (value == '1) ? value : value + timeout_t'(1);
  endfunction

  // ===========================================================================
  // Range
  // ===========================================================================

  vid_t  low_base;
  vsq_t  low_base_vsq;
  vinv_t low_base_vinv;
  vid_t  high_base;
  vsq_t  high_base_vsq;
  vinv_t high_base_vinv;
  trim_t force_base;

  // range after this cycle's acknowledge, before this cycle's new request
  always_comb begin
    low_base       = vid_low_q;
    low_base_vsq   = vsq_low_q;
    low_base_vinv  = vinv_low_q;
    high_base      = vid_high_q;
    high_base_vsq  = vsq_high_q;
    high_base_vinv = vinv_high_q;
    force_base     = force_q;
    if (rail_match) begin
      low_base       = accepted_vid_q;
      low_base_vsq   = accepted_vsq_q;
      low_base_vinv  = accepted_vinv_q;
      high_base      = accepted_vid_q;
      high_base_vsq  = accepted_vsq_q;
      high_base_vinv = accepted_vinv_q;
      if (rail_queued_q && rail_vid_q < accepted_vid_q) begin
        low_base      = rail_vid_q;
        low_base_vsq  = rail_vsq_q;
        low_base_vinv = rail_vinv_q;
      end
      if (rail_queued_q && rail_vid_q > accepted_vid_q) begin
        high_base      = rail_vid_q;
        high_base_vsq  = rail_vsq_q;
        high_base_vinv = rail_vinv_q;
      end
      if (accepted_trim_q == '0) begin
        force_base = rail_queued_q ? rail_trim_q : '0;
      end
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_queued_q      <= 1'b0;
      rail_vid_q         <= '0;
      rail_vsq_q         <= '0;
      rail_vinv_q        <= '0;
      rail_trim_q        <= '0;
      rail_backoff_q     <= 1'b0;
      rail_decrease_q    <= 1'b0;
      rail_open_q        <= 1'b0;
      rail_wait_q        <= 1'b0;
      rail_noack_q       <= 1'b0;
      accepted_vid_q     <= '0;
      accepted_vsq_q     <= '0;
      accepted_vinv_q    <= '0;
      accepted_trim_q    <= '0;
      accepted_backoff_q <= 1'b0;
      tag_next_q         <= '0;
      tag_newest_q       <= '0;
      ack_timer_q        <= '0;
      ready_timer_q      <= '0;
      vid_low_q          <= pmc_seq_pkg::VidUnknownLow;
      vsq_low_q          <= pmc_seq_pkg::VsqUnknown;
      vinv_low_q         <= pmc_seq_pkg::VinvUnknown;
      vid_high_q         <= pmc_seq_pkg::VidUnknownHigh;
      vsq_high_q         <= pmc_seq_pkg::VsqUnknown;
      vinv_high_q        <= pmc_seq_pkg::VinvUnknown;
      force_q            <= '0;
      falling_q          <= 1'b0;
      err_ack_q          <= 1'b0;
      err_ready_q        <= 1'b0;
    end else begin
      ack_timer_q <= bump(ack_timer_q);
      if (rail_queued_q && !ready_i) begin
        ready_timer_q <= bump(ready_timer_q);
      end

      if (rail_match) begin
        rail_open_q <= 1'b0;
        rail_wait_q <= 1'b0;
      end
      if (ack_fire) begin
        rail_wait_q <= 1'b0;
      end
      if (ready_fire) begin
        rail_noack_q <= 1'b1;
      end

      // acceptance of the queued request
      if (accept_i) begin
        rail_queued_q      <= 1'b0;
        rail_open_q        <= 1'b1;
        rail_wait_q        <= !rail_noack_q && !ready_fire;
        accepted_vid_q     <= rail_vid_q;
        accepted_vsq_q     <= rail_vsq_q;
        accepted_vinv_q    <= rail_vinv_q;
        accepted_trim_q    <= rail_trim_q;
        accepted_backoff_q <= rail_backoff_q;
        tag_newest_q       <= tag_next_q;
        tag_next_q         <= tag_next_q + tag_t'(1);
        ack_timer_q        <= timeout_t'(1);
      end

      // a back-off drops a trim decrease that has not reached the channel
      if (drop_i) begin
        rail_queued_q <= 1'b0;
      end

      // range
      vid_low_q   <= low_base;
      vsq_low_q   <= low_base_vsq;
      vinv_low_q  <= low_base_vinv;
      vid_high_q  <= high_base;
      vsq_high_q  <= high_base_vsq;
      vinv_high_q <= high_base_vinv;
      force_q     <= force_base;

      if (issue_i) begin
        rail_queued_q   <= 1'b1;
        rail_vid_q      <= issue_vid_i;
        rail_vsq_q      <= issue_vsq_i;
        rail_vinv_q     <= issue_vinv_i;
        rail_trim_q     <= issue_trim_i;
        rail_backoff_q  <= backoff_i && issue_vid_i > high_base;
        rail_decrease_q <= issue_trim_i != '0 && issue_vid_i < high_base;
        rail_noack_q    <= 1'b0;
        ready_timer_q   <= '0;
        if (issue_trim_i > force_base) begin
          force_q <= issue_trim_i;
        end
        if (issue_vid_i < low_base) begin
          vid_low_q  <= issue_vid_i;
          vsq_low_q  <= issue_vsq_i;
          vinv_low_q <= issue_vinv_i;
        end
        if (issue_vid_i > high_base) begin
          vid_high_q  <= issue_vid_i;
          vsq_high_q  <= issue_vsq_i;
          vinv_high_q <= issue_vinv_i;
        end
      end else if (flip_i && low_base == flip_vid_i && high_base == flip_vid_i) begin
        vsq_low_q   <= flip_vsq_i;
        vinv_low_q  <= flip_vinv_i;
        vsq_high_q  <= flip_vsq_i;
        vinv_high_q <= flip_vinv_i;
      end

      // decrease in flight
      if (issue_i && issue_vid_i < high_base) begin
        falling_q <= 1'b1;
      end else if (ack_fire || ready_fire) begin
        falling_q <= 1'b0;
      end else if (rail_match) begin
        falling_q <= rail_queued_q && !rail_noack_q && !drop_i && rail_vid_q < accepted_vid_q;
      end else if (drop_i) begin
        falling_q <= falling_q && rail_wait_q;
      end

      err_ack_q   <= (err_ack_q && !error_clear_i[0]) || ack_fire;
      err_ready_q <= (err_ready_q && !error_clear_i[1]) || ready_fire;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign queued_o          = rail_queued_q;
  assign queued_vid_o      = rail_vid_q;
  assign queued_trim_o     = rail_trim_q;
  assign queued_backoff_o  = rail_queued_q && rail_backoff_q;
  assign queued_decrease_o = rail_queued_q && rail_decrease_q;
  assign tag_o             = tag_next_q;
  assign open_o            = rail_open_q;
  assign wait_o            = rail_wait_q;
  assign backoff_ack_o     = rail_match && accepted_backoff_q;

  assign vid_low_o         = vid_low_q;
  assign vsq_low_o         = vsq_low_q;
  assign vinv_low_o        = vinv_low_q;
  assign vid_high_o        = vid_high_q;
  assign vsq_high_o        = vsq_high_q;
  assign vinv_high_o       = vinv_high_q;
  assign force_o           = force_q;
  assign falling_o         = falling_q;

  assign err_ack_o         = err_ack_q;
  assign err_ready_o       = err_ready_q;
  assign fire_o            = ack_fire || ready_fire;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(AcceptOnlyQueued, !accept_i || rail_queued_q)
  `PMC_ASSERT(DropOnlyQueued, !drop_i || (rail_queued_q && rail_decrease_q && !accept_i))
  `PMC_ASSERT(IssueOnlyEmpty, !issue_i || !rail_queued_q)
  `PMC_ASSERT(RangeOrdered, vid_low_q <= vid_high_q)
  `PMC_ASSERT(CollapsedEndsAgree,
              vid_low_q != vid_high_q || (vsq_low_q == vsq_high_q && vinv_low_q == vinv_high_q))
  `PMC_ASSERT(FallingInFlight, !falling_q || (rail_queued_q && !rail_noack_q) || rail_wait_q)
  `PMC_ASSERT(ForceCoversQueued, !rail_queued_q || rail_trim_q <= force_q)
  `PMC_ASSERT(ForceCoversAccepted, !rail_open_q || accepted_trim_q <= force_q)

endmodule
