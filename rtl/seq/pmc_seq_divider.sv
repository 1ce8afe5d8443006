// =============================================================================
// pmc_seq_divider.sv : divider handshake and bound of one domain
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq_divider
  import pmc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input timeout_t div_timeout_i,

    // new request
    input logic issue_i,
    input div_t issue_value_i,
    input logic unknown_i,

    // clock generator
    output logic req_o,
    output div_t value_o,
    input  logic ack_i,
    input  div_t ack_value_i,
    output logic bad_o,

    // state
    output logic wait_o,
    output logic open_o,
    output div_t high_o,

    // errors
    input  logic clear_i,
    output logic err_o,
    output logic fire_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  div_t     div_value_q;
  logic     div_req_q;
  logic     div_wait_q;
  logic     div_open_q;
  div_t     div_prev_value_q;
  logic     div_prev_open_q;
  div_t     div_high_q;
  timeout_t div_timer_q;
  logic     err_div_q;

  // ===========================================================================
  // Acknowledge and timeout
  // ===========================================================================

  logic     div_match;
  timeout_t div_limit;
  logic     div_fire;

  assign div_match = ack_i && (div_req_q ? div_prev_open_q && ack_value_i == div_prev_value_q
                                         : div_open_q && ack_value_i == div_value_q);
  assign bad_o = ack_i && !div_match;

  assign div_limit = (div_timeout_i == '0) ? timeout_t'(1) : div_timeout_i;
  assign div_fire = div_wait_q && !(div_match && !div_req_q) && (div_timer_q >= div_limit);

  function automatic timeout_t bump(timeout_t value);
    return (value == '1) ? value : value + timeout_t'(1);
  endfunction

  // ===========================================================================
  // Handshake
  // ===========================================================================

  // An acknowledge in the cycle that shows a new request belongs to the
  // request before it, as the clock generator has not seen the new one yet.
  div_t div_base;

  always_comb begin
    div_base = div_high_q;
    if (div_match) begin
      div_base = div_req_q && div_value_q > ack_value_i ? div_value_q : ack_value_i;
    end
    if (unknown_i) begin
      div_base = pmc_seq_pkg::DivUnknown;
    end
    if (issue_i && issue_value_i > div_base) begin
      div_base = issue_value_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_value_q      <= '0;
      div_req_q        <= 1'b0;
      div_wait_q       <= 1'b0;
      div_open_q       <= 1'b0;
      div_prev_value_q <= '0;
      div_prev_open_q  <= 1'b0;
      div_high_q       <= pmc_seq_pkg::DivUnknown;
      div_timer_q      <= '0;
      err_div_q        <= 1'b0;
    end else begin
      div_req_q   <= 1'b0;
      div_timer_q <= bump(div_timer_q);
      div_high_q  <= div_base;

      if (div_match && !div_req_q) begin
        div_open_q <= 1'b0;
        div_wait_q <= 1'b0;
      end
      if (div_fire) begin
        div_wait_q <= 1'b0;
      end

      if (issue_i) begin
        div_value_q      <= issue_value_i;
        div_req_q        <= 1'b1;
        div_wait_q       <= 1'b1;
        div_open_q       <= 1'b1;
        div_prev_value_q <= div_value_q;
        div_prev_open_q  <= div_open_q && !(div_match && !div_req_q);
        div_timer_q      <= timeout_t'(0);
      end

      err_div_q <= (err_div_q && !clear_i) || div_fire;
    end
  end

  assign req_o   = div_req_q;
  assign value_o = div_value_q;
  assign wait_o  = div_wait_q;
  assign open_o  = div_open_q;
  assign high_o  = div_high_q;
  assign err_o   = err_div_q;
  assign fire_o  = div_fire;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(HighCoversValue, div_high_q >= div_value_q)
  `PMC_ASSERT(WaitIsOpen, !div_wait_q || div_open_q)

endmodule
