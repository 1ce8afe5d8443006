// =============================================================================
// pmc_seq.sv : P-state sequencer with regulator and divider handshakes
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq
  import pmc_pkg::*;
  import pmc_seq_pkg::*;
#(
    // The parameter shadows the package count on purpose, so that the proof
    // can build the unit with two domains.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumDomains = 9,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned Entries    = PstateEntries
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // configuration
    input entry_idx_t  [NumDomains-1:0] request_i,
    input timeout_t                     ack_timeout_i,
    input timeout_t                     ready_timeout_i,
    input timeout_t                     div_timeout_i,
    input hysteresis_t                  hysteresis_i,

    // grants
    input logic                     grant_valid_i,
    input logic                     grant_drop_i,
    input budget_t [NumDomains-1:0] grant_i,
    input logic    [NumDomains-1:0] droop_busy_i,

    // trimming
    input  trim_cmd_e [NumDomains-1:0] trim_cmd_i,
    input  logic      [NumDomains-1:0] trim_enable_i,
    input  trim_t     [NumDomains-1:0] trim_limit_i,
    input  trim_t     [NumDomains-1:0] trim_backoff_i,
    output seq_trim_t [NumDomains-1:0] trim_o,

    // LDO control
    input  logic [NumDomains-1:0] ldo_bypass_i,
    output logic [NumDomains-1:0] ldo_hold_o,

    // tables and commits
    input  table_req_t                     table_i,
    output table_rsp_t                     table_o,
    input  logic        [  NumDomains-1:0] commit_i,
    output commit_rsp_t [  NumDomains-1:0] commit_o,
    input  logic        [3*NumDomains-1:0] error_clear_i,
    input  logic                           clear_i,

    // clock dividers
    output logic [NumDomains-1:0] div_req_o,
    output div_t [NumDomains-1:0] div_value_o,
    input  logic [NumDomains-1:0] div_ack_i,
    input  div_t [NumDomains-1:0] div_ack_value_i,

    // regulator
    output logic  vr_req_valid_o,
    input  logic  vr_req_ready_i,
    output rail_t vr_req_rail_o,
    output vid_t  vr_req_vid_o,
    output tag_t  vr_req_tag_o,
    input  logic  vr_ack_valid_i,
    input  rail_t vr_ack_rail_i,
    input  tag_t  vr_ack_tag_i,

    // operating point and status
    output oppoint_t           [NumDomains-1:0] oppoint_o,
    output budget_t            [NumDomains-1:0] demand_o,
    output logic               [NumDomains-1:0] div_failed_o,
    output logic               [NumDomains-1:0] vid_falling_o,
    output seq_domain_status_t [NumDomains-1:0] domain_status_o,
    output logic               [NumDomains-1:0] ack_timeout_o,
    output logic               [NumDomains-1:0] ready_timeout_o,
    output logic               [NumDomains-1:0] div_timeout_o,
    output status_count_t                       bad_ack_o,
    output logic                                timeout_event_o,
    output logic                                bad_ack_event_o,
    output logic                                div_timeout_event_o
);

  typedef logic [DomainIdxW-1:0] domain_t;

  // ===========================================================================
  // Store
  // ===========================================================================

  logic       [NumDomains-1:0]                           flip;
  logic       [NumDomains-1:0]                           fail;
  logic       [NumDomains-1:0]                           checked;
  logic       [NumDomains-1:0]                           answered;
  logic       [NumDomains-1:0]                           table_valid;
  logic       [NumDomains-1:0][Entries-1:0][BudgetW-1:0] mirror;
  vid_t       [NumDomains-1:0][Entries-1:0]              vid_column;
  div_t       [NumDomains-1:0]                           div0;
  logic       [NumDomains-1:0]                           need_active;
  logic       [NumDomains-1:0]                           need_shadow;
  logic       [NumDomains-1:0]                           need_floor;
  entry_idx_t [NumDomains-1:0]                           fetch_entry;
  entry_idx_t [NumDomains-1:0]                           floor_entry;
  logic       [NumDomains-1:0]                           fetch_grant;
  logic                                                  fetch_grant_shadow;
  logic                                                  fetch_grant_floor;
  logic       [NumDomains-1:0]                           fetch_data_valid;
  logic                                                  fetch_data_shadow;
  logic                                                  fetch_data_floor;
  row_t                                                  fetch_data;

  logic                                                  check_valid;
  logic       [DomainIdxW-1:0]                           check_domain;
  entry_idx_t                                            check_entry;
  row_t                                                  check_row;

  pmc_seq_store #(
      .NumDomains(NumDomains),
      .Entries   (Entries)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .table_i       (table_i),
      .table_o       (table_o),
      .commit_i      (commit_i),
      .flip_i        (flip),
      .fail_i        (fail),
      .checked_o     (checked),
      .answered_o    (answered),
      .commit_o      (commit_o),
      .table_valid_o (table_valid),
      .mirror_o      (mirror),
      .vid_column_o  (vid_column),
      .div0_o        (div0),
      .need_active_i (need_active),
      .need_shadow_i (need_shadow),
      .need_floor_i  (need_floor),
      .fetch_entry_i (fetch_entry),
      .floor_entry_i (floor_entry),
      .grant_o       (fetch_grant),
      .grant_shadow_o(fetch_grant_shadow),
      .grant_floor_o (fetch_grant_floor),
      .data_valid_o  (fetch_data_valid),
      .data_shadow_o (fetch_data_shadow),
      .data_floor_o  (fetch_data_floor),
      .data_o        (fetch_data),
      .check_valid_o (check_valid),
      .check_domain_o(check_domain),
      .check_entry_o (check_entry),
      .check_row_o   (check_row)
  );

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic                                     select_start_q;
  logic       [NumDomains-1:0][Entries-1:0] fits_q;
  logic       [NumDomains-1:0][Entries-1:0] clears_q;
  entry_idx_t [NumDomains-1:0]              select_request_q;
  logic                                     select_valid_q;
  entry_idx_t [NumDomains-1:0]              select_entry_q;

  // raise threshold, the grant less its margin
  budget_t    [NumDomains-1:0]              raise_level;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      raise_level[d] = grant_i[d];
      if (hysteresis_i != '0) begin
        raise_level[d] = grant_i[d] - (grant_i[d] >> hysteresis_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_start_q   <= 1'b0;
      fits_q           <= '0;
      clears_q         <= '0;
      select_request_q <= '0;
      select_valid_q   <= 1'b0;
      select_entry_q   <= '0;
    end else begin
      select_start_q <= grant_valid_i || grant_drop_i;
      select_valid_q <= select_start_q;

      // compare every entry with the grant and the raise threshold
      if (grant_valid_i || grant_drop_i) begin
        for (int d = 0; d < NumDomains; d++) begin
          for (int e = 0; e < Entries; e++) begin
            fits_q[d][e]   <= mirror[d][e] <= grant_i[d];
            clears_q[d][e] <= mirror[d][e] <= raise_level[d];
          end
          select_request_q[d] <= request_i[d];
        end
      end

      // highest fitting entry at or below the request, above the previous
      // selection only with the margin. The requested entry needs none,
      // since the allocator caps the grant at its nominal power.
      if (select_start_q) begin
        for (int d = 0; d < NumDomains; d++) begin
          select_entry_q[d] <= '0;
          for (int e = 1; e < Entries; e++) begin
            if (fits_q[d][e] && entry_idx_t'(e) <= select_request_q[d] &&
                (entry_idx_t'(e) <= select_entry_q[d] || entry_idx_t'(e) == select_request_q[d] ||
                 clears_q[d][e])) begin
              select_entry_q[d] <= entry_idx_t'(e);
            end
          end
        end
      end
    end
  end

  // demand toward the allocator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demand_o <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        demand_o[d] <= '0;
        for (int e = 0; e < Entries; e++) begin
          if (request_i[d] == entry_idx_t'(e)) begin
            demand_o[d] <= mirror[d][e];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Domains
  // ===========================================================================

  logic  [NumDomains-1:0] rail_pickable;
  logic  [NumDomains-1:0] rail_backoff;
  logic  [NumDomains-1:0] rail_decrease;
  vid_t  [NumDomains-1:0] rail_vid;
  tag_t  [NumDomains-1:0] rail_tag;
  trim_t [NumDomains-1:0] rail_trim;
  logic  [NumDomains-1:0] on_channel;
  logic  [NumDomains-1:0] trim_enable;
  logic  [NumDomains-1:0] accept;
  logic  [NumDomains-1:0] ack;
  logic  [NumDomains-1:0] div_bad;
  logic  [NumDomains-1:0] rail_bad;
  logic  [NumDomains-1:0] rail_fire;
  logic  [NumDomains-1:0] div_fire;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    assign ack[d] = vr_ack_valid_i && (vr_ack_rail_i == rail_t'(d));

    // the uncore has no monitors and is never trimmed
    if (d < NumClusters) begin : gen_trimmed
      assign trim_enable[d] = trim_enable_i[d];
    end else begin : gen_untrimmed
      logic unused_enable;
      assign trim_enable[d] = 1'b0;
      assign unused_enable  = trim_enable_i[d];
    end

    pmc_seq_domain #(
        .Entries(Entries)
    ) u_domain (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .enable_i(enable_i),
        .table_valid_i(table_valid[d]),
        .div0_i(div0[d]),
        .ack_timeout_i(ack_timeout_i),
        .ready_timeout_i(ready_timeout_i),
        .div_timeout_i(div_timeout_i),
        .droop_busy_i(droop_busy_i[d]),
        .ldo_bypass_i(ldo_bypass_i[d]),
        .ldo_hold_o(ldo_hold_o[d]),
        .select_i(select_valid_q),
        .select_entry_i(select_entry_q[d]),
        .commit_i(commit_i[d]),
        .checked_i(checked[d]),
        .answered_i(answered[d]),
        .flip_o(flip[d]),
        .fail_o(fail[d]),
        .need_active_o(need_active[d]),
        .need_shadow_o(need_shadow[d]),
        .need_floor_o(need_floor[d]),
        .fetch_entry_o(fetch_entry[d]),
        .floor_entry_o(floor_entry[d]),
        .grant_i(fetch_grant[d]),
        .grant_shadow_i(fetch_grant_shadow),
        .grant_floor_i(fetch_grant_floor),
        .data_valid_i(fetch_data_valid[d]),
        .data_shadow_i(fetch_data_shadow),
        .data_floor_i(fetch_data_floor),
        .data_i(fetch_data),
        .trim_enable_i(trim_enable[d]),
        .trim_limit_i(trim_limit_i[d]),
        .trim_backoff_i(trim_backoff_i[d]),
        .trim_cmd_i(trim_cmd_i[d]),
        .vid_column_i(vid_column[d]),
        .trim_o(trim_o[d]),
        .div_req_o(div_req_o[d]),
        .div_value_o(div_value_o[d]),
        .div_ack_i(div_ack_i[d]),
        .div_ack_value_i(div_ack_value_i[d]),
        .div_bad_o(div_bad[d]),
        .rail_pickable_o(rail_pickable[d]),
        .rail_backoff_o(rail_backoff[d]),
        .rail_decrease_o(rail_decrease[d]),
        .rail_vid_o(rail_vid[d]),
        .rail_tag_o(rail_tag[d]),
        .rail_trim_o(rail_trim[d]),
        .on_channel_i(on_channel[d]),
        .accept_i(accept[d]),
        .ready_i(vr_req_ready_i),
        .ack_i(ack[d]),
        .ack_tag_i(vr_ack_tag_i),
        .rail_bad_o(rail_bad[d]),
        .falling_o(vid_falling_o[d]),
        .error_clear_i({
          error_clear_i[2*NumDomains+d], error_clear_i[NumDomains+d], error_clear_i[d]
        }),
        .err_ack_o(ack_timeout_o[d]),
        .err_ready_o(ready_timeout_o[d]),
        .err_div_o(div_timeout_o[d]),
        .rail_fire_o(rail_fire[d]),
        .div_fire_o(div_fire[d]),
        .oppoint_o(oppoint_o[d]),
        .status_o(domain_status_o[d])
    );
  end

  assign div_failed_o = div_timeout_o;

  // ===========================================================================
  // Regulator channel
  // ===========================================================================

  logic    channel_valid_q;
  domain_t channel_domain_q;
  vid_t    channel_vid_q;
  tag_t    channel_tag_q;
  domain_t channel_pointer_q;
  logic    channel_accept;
  logic    channel_load;
  logic    pick_valid;
  domain_t pick_domain;

  assign channel_accept = channel_valid_q && vr_req_ready_i;
  assign channel_load   = !channel_valid_q || channel_accept;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      on_channel[d] = channel_valid_q && channel_domain_q == domain_t'(d);
    end
  end

  // Back-off raises go ahead of trim decreases. Every other request keeps
  // the round-robin order from the domain after the last one put on the
  // channel.
  logic backoff_waiting;

  assign backoff_waiting = |(rail_backoff & ~on_channel);

  always_comb begin
    pick_valid  = 1'b0;
    pick_domain = '0;
    for (int i = 0; i < NumDomains; i++) begin
      int index;
      index = int'(channel_pointer_q) + i;
      if (index >= int'(NumDomains)) begin
        index = index - int'(NumDomains);
      end
      if (!pick_valid && rail_pickable[index] && !on_channel[index] &&
          !(backoff_waiting && rail_decrease[index])) begin
        pick_valid  = 1'b1;
        pick_domain = domain_t'(index);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_valid_q   <= 1'b0;
      channel_domain_q  <= '0;
      channel_vid_q     <= '0;
      channel_tag_q     <= '0;
      channel_pointer_q <= '0;
    end else if (channel_load) begin
      channel_valid_q <= pick_valid;
      if (pick_valid) begin
        channel_domain_q <= pick_domain;
        channel_vid_q <= rail_vid[pick_domain];
        channel_tag_q <= rail_tag[pick_domain];
        channel_pointer_q <= (int'(pick_domain) == int'(NumDomains) - 1) ? '0
                                                                          : pick_domain + domain_t'(1);
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      accept[d] = channel_accept && channel_domain_q == domain_t'(d);
    end
  end

  assign vr_req_valid_o = channel_valid_q;
  assign vr_req_rail_o  = rail_t'(channel_domain_q);
  assign vr_req_vid_o   = channel_vid_q;
  assign vr_req_tag_o   = channel_tag_q;

  // ===========================================================================
  // Bad acknowledges and events
  // ===========================================================================

  logic          [DomainIdxW+1:0] drops;
  logic                           rail_out_of_range;
  logic          [       DataW:0] bad_sum;
  status_count_t                  bad_ack_q;
  logic                           bad_event_q;
  logic                           timeout_event_q;
  logic                           div_event_q;

  assign rail_out_of_range = vr_ack_valid_i && (int'(vr_ack_rail_i) >= int'(NumDomains));

  always_comb begin
    drops = (DomainIdxW + 2)'(rail_out_of_range);
    for (int d = 0; d < NumDomains; d++) begin
      drops = drops + (DomainIdxW + 2)'(rail_bad[d]) + (DomainIdxW + 2)'(div_bad[d]);
    end
  end

  assign bad_sum = {1'b0, clear_i ? '0 : bad_ack_q} + (DataW + 1)'(drops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_ack_q       <= '0;
      bad_event_q     <= 1'b0;
      timeout_event_q <= 1'b0;
      div_event_q     <= 1'b0;
    end else begin
      bad_ack_q       <= bad_sum[DataW] ? '1 : bad_sum[DataW-1:0];
      bad_event_q     <= drops != '0;
      timeout_event_q <= |rail_fire;
      div_event_q     <= |div_fire;
    end
  end

  assign bad_ack_o           = bad_ack_q;
  assign bad_ack_event_o     = bad_event_q;
  assign timeout_event_o     = timeout_event_q;
  assign div_timeout_event_o = div_event_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT_SEQ(ChannelHeld, vr_req_valid_o && !vr_req_ready_i |=> vr_req_valid_o && $stable
                               (vr_req_rail_o) && $stable(vr_req_vid_o) && $stable(vr_req_tag_o))
  `PMC_ASSERT(ChannelVidValid, !vr_req_valid_o || vr_req_vid_o <= vid_t'(VidMax))

  // voltage safety, seen from the ports and the trim of each request
`ifndef SYNTHESIS
  logic  [NumDomains-1:0] oppoint_known;
  logic                   unused_check;
  trim_t                  channel_trim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_trim_q <= '0;
    end else if (channel_load && pick_valid) begin
      channel_trim_q <= rail_trim[pick_domain];
    end
  end

  assign unused_check = ^{check_row.vinv, check_row.vsq, check_row.nominal};

  for (genvar d = 0; d < NumDomains; d++) begin : gen_known
    assign oppoint_known[d] = oppoint_o[d].known;
  end

  pmc_seq_vsafe #(
      .NumDomains(NumDomains),
      .Entries   (Entries)
  ) u_vsafe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_valid_i  (check_valid),
      .check_domain_i (check_domain),
      .check_entry_i  (check_entry),
      .check_vid_i    (check_row.vid),
      .check_div_i    (check_row.divider),
      .commit_o       (commit_o),
      .known_i        (oppoint_known),
      .div_req_i      (div_req_o),
      .div_value_i    (div_value_o),
      .div_ack_i      (div_ack_i),
      .div_ack_value_i(div_ack_value_i),
      .vr_req_valid_i (vr_req_valid_o),
      .vr_req_ready_i (vr_req_ready_i),
      .vr_req_rail_i  (vr_req_rail_o),
      .vr_req_vid_i   (vr_req_vid_o),
      .vr_req_tag_i   (vr_req_tag_o),
      .vr_req_trim_i  (channel_trim_q),
      .trim_limit_i   (trim_limit_i),
      .vr_ack_valid_i (vr_ack_valid_i),
      .vr_ack_rail_i  (vr_ack_rail_i),
      .vr_ack_tag_i   (vr_ack_tag_i),
      .ldo_bypass_i   (ldo_bypass_i)
  );
`else
  logic unused_check;

  assign unused_check = ^{check_valid, check_domain, check_entry, check_row, rail_trim};
`endif

endmodule
