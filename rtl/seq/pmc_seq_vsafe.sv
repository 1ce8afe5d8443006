// =============================================================================
// pmc_seq_vsafe.sv : rail voltage never below table minimum less trim
// =============================================================================

`include "pmc_assert.svh"

// The checker is left out of synthesis. The proof reads it with SYNTHESIS
// undefined.
`ifndef SYNTHESIS

module pmc_seq_vsafe
  import pmc_pkg::*;
#(
    // The parameter shadows the package count on purpose, so that the proof
    // can build the unit with two domains.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumDomains = 9,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned Entries    = PstateEntries
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         check_valid_i,
    input logic        [DomainIdxW-1:0] check_domain_i,
    input entry_idx_t                   check_entry_i,
    input vid_t                         check_vid_i,
    input div_t                         check_div_i,
    input commit_rsp_t [NumDomains-1:0] commit_o,
    input logic        [NumDomains-1:0] known_i,
    input logic        [NumDomains-1:0] div_req_i,
    input div_t        [NumDomains-1:0] div_value_i,
    input logic        [NumDomains-1:0] div_ack_i,
    input div_t        [NumDomains-1:0] div_ack_value_i,
    input logic                         vr_req_valid_i,
    input logic                         vr_req_ready_i,
    input rail_t                        vr_req_rail_i,
    input vid_t                         vr_req_vid_i,
    input tag_t                         vr_req_tag_i,
    input trim_t                        vr_req_trim_i,
    input trim_t       [NumDomains-1:0] trim_limit_i,
    input logic                         vr_ack_valid_i,
    input rail_t                        vr_ack_rail_i,
    input tag_t                         vr_ack_tag_i,
    input logic        [NumDomains-1:0] ldo_bypass_i
);

  localparam int unsigned MinVidW = VidW + 1;
  localparam int unsigned EntryW = $clog2(Entries);

  logic unused_entry;

  assign unused_entry = ^check_entry_i;

  // ===========================================================================
  // Committed tables, VID and divider columns
  // ===========================================================================

  // The shadow rows are copied as the commit check reads them. The shadow
  // cannot change while its commit is pending, so these are the rows that a
  // done commit makes active.
  vid_t  [NumDomains-1:0][Entries-1:0] checked_vid_q;
  div_t  [NumDomains-1:0][Entries-1:0] checked_div_q;
  vid_t  [NumDomains-1:0][Entries-1:0] active_vid_q;
  div_t  [NumDomains-1:0][Entries-1:0] active_div_q;
  logic  [NumDomains-1:0]              active_valid_q;

  // ===========================================================================
  // Rail and divider envelopes
  // ===========================================================================

  vid_t  [NumDomains-1:0]              rail_low_q;
  vid_t  [NumDomains-1:0]              rail_newest_q;
  trim_t [NumDomains-1:0]              rail_newest_trim_q;
  trim_t [NumDomains-1:0]              force_q;
  tag_t  [NumDomains-1:0]              rail_tag_q;
  logic  [NumDomains-1:0]              rail_open_q;
  div_t  [NumDomains-1:0]              div_high_q;
  div_t  [NumDomains-1:0]              div_newest_q;
  logic  [NumDomains-1:0]              div_open_q;

  // bypass in the cycle in which a request on div_req_i was decided
  logic  [NumDomains-1:0]              bypass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= '0;
    end else begin
      bypass_q <= ldo_bypass_i;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    logic accepted;
    logic acked;
    logic div_acked;
    vid_t low_after_ack;
    div_t high_after_ack;
    trim_t force_after_ack;
    logic [MinVidW-1:0] minimum;
    logic [MinVidW-1:0] raise_minimum;
    logic raise;
    logic meets;

    assign accepted = vr_req_valid_i && vr_req_ready_i && vr_req_rail_i == rail_t'(d);
    assign acked     = vr_ack_valid_i && vr_ack_rail_i == rail_t'(d) && rail_open_q[d] &&
                       vr_ack_tag_i == rail_tag_q[d];
    assign div_acked = div_ack_i[d] && div_open_q[d] && div_ack_value_i[d] == div_newest_q[d];

    assign low_after_ack = acked ? rail_newest_q[d] : rail_low_q[d];
    // The trim in force drops once the range meets the untrimmed minimum, and
    // an acknowledge leaves the trim of the request that the rail reached.
    assign force_after_ack = acked ? rail_newest_trim_q[d] : (meets ? '0 : force_q[d]);
    assign high_after_ack = div_acked ? div_ack_value_i[d] : div_high_q[d];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        checked_vid_q[d]      <= '0;
        checked_div_q[d]      <= '0;
        active_vid_q[d]       <= '0;
        active_div_q[d]       <= '0;
        active_valid_q[d]     <= 1'b0;
        rail_low_q[d]         <= '0;
        rail_newest_q[d]      <= '0;
        rail_newest_trim_q[d] <= '0;
        force_q[d]            <= '0;
        rail_tag_q[d]         <= '0;
        rail_open_q[d]        <= 1'b0;
        div_high_q[d]         <= '1;
        div_newest_q[d]       <= '0;
        div_open_q[d]         <= 1'b0;
      end else begin
        if (check_valid_i && check_domain_i == DomainIdxW'(d)) begin
          checked_vid_q[d][check_entry_i[EntryW-1:0]] <= check_vid_i;
          checked_div_q[d][check_entry_i[EntryW-1:0]] <= check_div_i;
        end
        if (commit_o[d].done) begin
          active_vid_q[d]   <= checked_vid_q[d];
          active_div_q[d]   <= checked_div_q[d];
          active_valid_q[d] <= 1'b1;
        end

        // the rail may be anywhere between its last acknowledged VID and
        // every VID accepted since, and may carry the largest trim of those
        // requests
        rail_low_q[d] <= low_after_ack;
        force_q[d]    <= force_after_ack;
        if (acked) begin
          rail_open_q[d] <= 1'b0;
        end
        if (accepted) begin
          rail_low_q[d] <= (vr_req_vid_i < low_after_ack) ? vr_req_vid_i : low_after_ack;
          rail_newest_q[d] <= vr_req_vid_i;
          rail_newest_trim_q[d] <= vr_req_trim_i;
          force_q[d] <= (vr_req_trim_i > force_after_ack) ? vr_req_trim_i : force_after_ack;
          rail_tag_q[d] <= vr_req_tag_i;
          rail_open_q[d] <= 1'b1;
        end

        // the divider may be at any value requested since its last acknowledge
        div_high_q[d] <= high_after_ack;
        if (div_acked) begin
          div_open_q[d] <= 1'b0;
        end
        if (div_req_i[d]) begin
          div_high_q[d]   <= (div_value_i[d] > high_after_ack) ? div_value_i[d] : high_after_ack;
          div_newest_q[d] <= div_value_i[d];
          div_open_q[d]   <= 1'b1;
        end
      end
    end

    // VID of the lowest entry whose divider reaches the highest possible one
    always_comb begin
      minimum = {1'b1, {VidW{1'b0}}};
      for (int e = Entries - 1; e >= 0; e--) begin
        if (active_div_q[d][e] >= div_high_q[d]) begin
          minimum = {1'b0, active_vid_q[d][e]};
        end
      end
    end

    // untrimmed table minimum of a divider request above the bound it finds
    assign raise = div_req_i[d] && div_value_i[d] > div_high_q[d];

    always_comb begin
      raise_minimum = {1'b1, {VidW{1'b0}}};
      for (int e = Entries - 1; e >= 0; e--) begin
        if (active_div_q[d][e] >= div_value_i[d]) begin
          raise_minimum = {1'b0, active_vid_q[d][e]};
        end
      end
    end

    assign meets = {1'b0, rail_low_q[d]} >= minimum;

    `PMC_ASSERT(VoltageSafe,
                !known_i[d] || !active_valid_q[d] ||
                {1'b0, rail_low_q[d]} + MinVidW'(force_q[d]) >= minimum)
    `PMC_ASSERT(
        RaiseSafe,
        !known_i[d] || !active_valid_q[d] || !raise || {1'b0, rail_low_q[d]} >= raise_minimum)
    `PMC_ASSERT(RaiseInLdoBypass, !known_i[d] || !raise || bypass_q[d])
    `PMC_ASSERT(TrimInForceLimit,
                !known_i[d] || !active_valid_q[d] || meets || force_q[d] <= trim_limit_i[d])
  end

endmodule

`endif
