// =============================================================================
// pmc_seq_domain.sv : step rules, goal rows and divider of one domain
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq_domain
  import pmc_pkg::*;
  import pmc_seq_pkg::*;
#(
    parameter int unsigned Entries = PstateEntries
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     enable_i,
    input logic     table_valid_i,
    input div_t     div0_i,
    input timeout_t ack_timeout_i,
    input timeout_t ready_timeout_i,
    input timeout_t div_timeout_i,
    input logic     droop_busy_i,

    // LDO control
    input  logic ldo_bypass_i,
    output logic ldo_hold_o,

    // selection
    input logic       select_i,
    input entry_idx_t select_entry_i,

    // commit
    input  logic commit_i,
    input  logic checked_i,
    input  logic answered_i,
    output logic flip_o,
    output logic fail_o,

    // goal row fetch
    output logic       need_active_o,
    output logic       need_shadow_o,
    output logic       need_floor_o,
    output entry_idx_t fetch_entry_o,
    output entry_idx_t floor_entry_o,
    input  logic       grant_i,
    input  logic       grant_shadow_i,
    input  logic       grant_floor_i,
    input  logic       data_valid_i,
    input  logic       data_shadow_i,
    input  logic       data_floor_i,
    input  row_t       data_i,

    // trim
    input  logic                    trim_enable_i,
    input  trim_t                   trim_limit_i,
    input  trim_t                   trim_backoff_i,
    input  trim_cmd_e               trim_cmd_i,
    input  vid_t      [Entries-1:0] vid_column_i,
    output seq_trim_t               trim_o,

    // divider
    output logic div_req_o,
    output div_t div_value_o,
    input  logic div_ack_i,
    input  div_t div_ack_value_i,
    output logic div_bad_o,

    // regulator
    output logic  rail_pickable_o,
    output logic  rail_backoff_o,
    output logic  rail_decrease_o,
    output vid_t  rail_vid_o,
    output tag_t  rail_tag_o,
    output trim_t rail_trim_o,
    input  logic  on_channel_i,
    input  logic  accept_i,
    input  logic  ready_i,
    input  logic  ack_i,
    input  tag_t  ack_tag_i,
    output logic  rail_bad_o,
    output logic  falling_o,

    // errors
    input  logic [2:0] error_clear_i,
    output logic       err_ack_o,
    output logic       err_ready_o,
    output logic       err_div_o,
    output logic       rail_fire_o,
    output logic       div_fire_o,

    // state
    output oppoint_t           oppoint_o,
    output seq_domain_status_t status_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic       goal_valid_q;
  entry_idx_t goal_entry_q;
  logic       held_valid_q;
  entry_idx_t held_entry_q;
  entry_idx_t applied_q;
  logic       known_q;

  row_t       row_active_q;
  row_t       row_shadow_q;
  logic       ready_active_q;
  logic       ready_shadow_q;
  logic       need_active_q;
  logic       need_shadow_q;
  logic       checked_q;

  // divider
  div_t       div_value;
  logic       div_wait;
  logic       div_open;
  div_t       div_high;
  div_t       div_bound;
  logic       err_div;
  logic       div_fire;

  logic       floor_fetched_q;
  logic       floor_need_q;
  logic       floor_ready_q;
  entry_idx_t floor_entry_q;
  div_t       floor_div_q;
  logic       backoff_open_q;

  // rail
  logic       rail_queued;
  vid_t       rail_vid;
  logic       rail_open;
  logic       rail_wait;
  vid_t       vid_low;
  vid_t       vid_high;
  trim_t      trim_force;
  logic       err_ack;
  logic       err_ready;
  logic       rail_fire;

  // trim
  trim_t      trim;
  logic       trim_deeper;
  trim_t      trim_memory;

  // ===========================================================================
  // Wanted point
  // ===========================================================================

  div_t       want_base_div;
  div_t       want_div;
  vid_t       want_full_vid;
  vsq_t       want_full_vsq;
  vinv_t      want_full_vinv;
  vid_t       want_vid;
  vsq_t       want_vsq;
  vinv_t      want_vinv;
  logic       rows_ready;
  logic       commit_mode;
  logic       floor_cap;

  assign commit_mode = known_q && checked_i;

  always_comb begin
    want_base_div  = row_active_q.divider;
    want_full_vid  = row_active_q.vid;
    want_full_vsq  = row_active_q.vsq;
    want_full_vinv = row_active_q.vinv;
    if (!known_q) begin
      want_base_div = div0_i;
    end else if (commit_mode) begin
      if (row_shadow_q.divider < row_active_q.divider) begin
        want_base_div = row_shadow_q.divider;
      end
      if (row_shadow_q.vid > row_active_q.vid) begin
        want_full_vid  = row_shadow_q.vid;
        want_full_vsq  = row_shadow_q.vsq;
        want_full_vinv = row_shadow_q.vinv;
      end
    end
  end

  assign want_div = (floor_cap && floor_div_q < want_base_div) ? floor_div_q : want_base_div;

  // trimmed VID, with V squared and 1/V from the constant table
  pmc_seq_vid_pkg::vid_point_t trim_point;

  assign want_vid   = (want_full_vid > vid_t'(trim)) ? want_full_vid - vid_t'(trim) : '0;
  assign trim_point = pmc_seq_vid_pkg::vid_point(want_vid);
  assign want_vsq   = (trim == '0) ? want_full_vsq : trim_point.vsq;
  assign want_vinv  = (trim == '0) ? want_full_vinv : trim_point.vinv;

  // A shadow row fetched for an earlier, failed commit can still be marked
  // ready when the next check passes, so the shadow row counts only from the
  // second cycle of a passed check, after the refetch has been requested.
  assign rows_ready = ready_active_q && (!commit_mode || (ready_shadow_q && checked_q));

  logic can_issue;
  logic rail_error;
  logic any_error;

  assign can_issue  = enable_i && table_valid_i && goal_valid_q && rows_ready;
  assign rail_error = err_ack || err_ready;
  assign any_error  = rail_error || err_div;

  // ===========================================================================
  // Step rules
  // ===========================================================================

  logic div_settled;
  logic div_at_want;
  logic div_raise;
  logic div_lift;
  logic div_down;
  logic div_up;
  logic div_issue;
  logic rail_settled;
  logic rail_issue;

  assign div_settled = !div_open && (div_high == div_value);
  assign div_at_want = div_settled && (div_value == want_div);

  // A divider raise needs the untrimmed VID, so a trim never lets the
  // divider rise ahead of the rail. While the range carries a trim, a request
  // above the bound left by this cycle's acknowledge counts as a raise, even
  // if an older, higher request is still open.
  assign div_raise = want_div > (trim_force != '0 ? div_bound : div_high);
  assign div_down = can_issue && (want_div < div_value);

  // Every request above the bound left by this cycle's acknowledge waits for
  // all cores of the domain to be in bypass, because a regulating core's
  // reference was set for the divider in force.
  assign div_lift = want_div > div_bound;
  assign div_up       = can_issue && !div_down && !div_at_want && !div_wait && !err_div &&
                        (!div_raise || (!droop_busy_i && known_q && vid_low >= want_full_vid)) &&
                        (!div_lift || ldo_bypass_i);
  assign div_issue = div_down || div_up;

  assign rail_settled = !rail_queued && !rail_open && (vid_low == want_vid) && (vid_high == want_vid);
  assign rail_issue   = can_issue && !rail_settled && !rail_queued && !rail_error &&
                        !(rail_wait && rail_vid == want_vid) &&
                        (want_vid >= vid_low || (div_settled && div_value <= want_div)) &&
                        (want_vid >= rail_vid || !droop_busy_i) &&
                        (known_q || div_at_want);

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic flip_known;
  logic flip_unknown;

  assign flip_known   = commit_mode && rows_ready && div_at_want && rail_settled;
  assign flip_unknown = !known_q && checked_i && !div_wait && !rail_queued && !rail_wait;
  assign fail_o       = checked_i && any_error;
  assign flip_o       = checked_i && !any_error && (flip_known || flip_unknown);

  // ===========================================================================
  // Goal and fetch
  // ===========================================================================

  logic       take;
  entry_idx_t take_entry;
  logic       select_ok;
  logic       refetch;

  logic       pending;

  assign select_ok = select_i && enable_i && table_valid_i;
  assign pending   = commit_i && !answered_i;

  always_comb begin
    take       = 1'b0;
    take_entry = select_entry_i;
    if (select_ok && !(pending && goal_valid_q && select_entry_i > goal_entry_q)) begin
      take = 1'b1;
    end else if (!select_ok && held_valid_q && !pending) begin
      take       = 1'b1;
      take_entry = held_entry_q;
    end
  end

  assign refetch = take && (!goal_valid_q || take_entry != goal_entry_q);

  logic grant_active;
  logic grant_shadow;
  logic grant_floor;
  logic data_active;
  logic data_shadow;
  logic data_floor;

  assign grant_active = grant_i && !grant_shadow_i && !grant_floor_i;
  assign grant_shadow = grant_i && grant_shadow_i;
  assign data_active  = data_valid_i && !data_shadow_i && !data_floor_i;
  assign data_shadow  = data_valid_i && data_shadow_i;
  assign grant_floor  = grant_i && grant_floor_i;
  assign data_floor   = data_valid_i && data_floor_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      goal_valid_q   <= 1'b0;
      goal_entry_q   <= '0;
      held_valid_q   <= 1'b0;
      held_entry_q   <= '0;
      applied_q      <= '0;
      need_active_q  <= 1'b0;
      need_shadow_q  <= 1'b0;
      ready_active_q <= 1'b0;
      ready_shadow_q <= 1'b0;
      row_active_q   <= '0;
      row_shadow_q   <= '0;
      checked_q      <= 1'b0;
    end else begin
      checked_q <= checked_i;

      // selection and held selection
      if (take) begin
        goal_valid_q <= 1'b1;
        goal_entry_q <= take_entry;
        held_valid_q <= 1'b0;
      end else if (select_ok) begin
        held_valid_q <= 1'b1;
        held_entry_q <= select_entry_i;
      end

      // fetch grants
      if (grant_active) begin
        need_active_q <= 1'b0;
      end
      if (grant_shadow) begin
        need_shadow_q <= 1'b0;
      end

      // fetched rows
      if (data_active) begin
        row_active_q   <= data_i;
        ready_active_q <= !need_active_q;
      end
      if (data_shadow) begin
        row_shadow_q   <= data_i;
        ready_shadow_q <= !need_shadow_q;
      end

      // a passed check needs the new row at the goal entry
      if (checked_i && !checked_q) begin
        need_shadow_q  <= 1'b1;
        ready_shadow_q <= 1'b0;
      end

      if (refetch) begin
        need_active_q  <= 1'b1;
        ready_active_q <= 1'b0;
        need_shadow_q  <= checked_i;
        ready_shadow_q <= 1'b0;
      end

      // bank flip makes the new row the goal row
      if (flip_o) begin
        if (known_q) begin
          row_active_q   <= row_shadow_q;
          ready_active_q <= ready_shadow_q && !refetch;
          need_active_q  <= refetch;
        end else begin
          need_active_q  <= 1'b1;
          ready_active_q <= 1'b0;
        end
        need_shadow_q  <= 1'b0;
        ready_shadow_q <= 1'b0;
      end

      // applied entry
      if (known_q && !checked_i && ready_active_q && goal_valid_q && div_settled &&
          div_value == row_active_q.divider && rail_settled) begin
        applied_q <= goal_entry_q;
      end
    end
  end

  assign need_active_o = need_active_q;
  assign need_shadow_o = need_shadow_q && checked_i;
  assign fetch_entry_o = goal_entry_q;

  // ===========================================================================
  // Trim
  // ===========================================================================

  vid_t goal_vid;
  vid_t take_vid;
  logic trim_zero;
  logic trim_forget;
  logic trim_settled;
  logic backoff_take;

  assign goal_vid = vid_column_i[goal_entry_q];
  assign take_vid = vid_column_i[take_entry];

  // A divider raise towards the goal row is due, so the rail must reach the
  // untrimmed VID first.
  assign trim_zero = !known_q || checked_i || err_div || div_fire ||
                     (ready_active_q && row_active_q.divider > div_high);

  // The divider term of trim_zero is left out, because it is the zero of a
  // move to a faster entry, which must keep the memory.
  assign trim_forget = !known_q || checked_i || any_error || div_fire || rail_fire;

  assign trim_settled = enable_i && table_valid_i && trim_enable_i && known_q && !commit_i &&
                        !checked_i && !refetch && goal_valid_q && ready_active_q && div_at_want &&
                        rail_settled && !any_error;

  pmc_seq_trim #(
      .Entries(Entries)
  ) u_trim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (trim_enable_i),
      .limit_i     (trim_limit_i),
      .backoff_i   (trim_backoff_i),
      .cmd_i       (trim_cmd_i),
      .zero_i      (trim_zero),
      .forget_i    (trim_forget),
      .settled_i   (trim_settled),
      .move_i      (refetch),
      .faster_i    (!goal_valid_q || take_entry > goal_entry_q),
      .goal_entry_i(goal_entry_q),
      .goal_vid_i  (goal_vid),
      .move_vid_i  (take_vid),
      .high_i      (vid_high),
      .trim_o      (trim),
      .backoff_o   (backoff_take),
      .deeper_o    (trim_deeper),
      .memory_o    (trim_memory)
  );

  // back-off outstanding until its raise is made or no longer needed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backoff_open_q <= 1'b0;
    end else if (backoff_take) begin
      backoff_open_q <= 1'b1;
    end else if (rail_issue || rail_settled || refetch || trim_zero || !trim_enable_i) begin
      backoff_open_q <= 1'b0;
    end
  end

  logic rail_drop;

  assign rail_drop = backoff_take && rail_decrease_o && !on_channel_i;

  // A request raised while a higher divider may still be applied carries
  // the trim in force as well, because the rail it leaves may still be
  // carrying that trim for the higher divider.
  trim_t rail_trim;
  logic  untrimmed_point;

  always_comb begin
    rail_trim = trim;
    if (div_high > want_div && trim_force > trim) begin
      rail_trim = trim_force;
    end
  end

  assign untrimmed_point = known_q && !checked_i && ready_active_q && trim == '0 && div_settled &&
                           div_value == row_active_q.divider && rail_settled;

  // ===========================================================================
  // Floor after a rail timeout
  // ===========================================================================

  // Highest entry whose untrimmed VID the low end of the range meets. The
  // divider of that row is fetched, since only the VID column is mirrored.
  logic       floor_on;
  entry_idx_t floor_entry;

  assign floor_on = rail_error && known_q && trim_force != '0;

  always_comb begin
    floor_entry = '0;
    for (int e = 1; e < Entries; e++) begin
      if (vid_column_i[e] <= vid_low) begin
        floor_entry = entry_idx_t'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_fetched_q <= 1'b0;
      floor_need_q    <= 1'b0;
      floor_ready_q   <= 1'b0;
      floor_entry_q   <= '0;
      floor_div_q     <= '0;
    end else begin
      if (grant_floor) begin
        floor_need_q <= 1'b0;
      end
      if (data_floor) begin
        floor_div_q   <= data_i.divider;
        floor_ready_q <= !floor_need_q;
      end
      if (floor_on && (!floor_fetched_q || floor_entry != floor_entry_q)) begin
        floor_fetched_q <= 1'b1;
        floor_need_q    <= 1'b1;
        floor_ready_q   <= 1'b0;
        floor_entry_q   <= floor_entry;
      end
      if (!floor_on) begin
        floor_fetched_q <= 1'b0;
        floor_need_q    <= 1'b0;
        floor_ready_q   <= 1'b0;
      end
    end
  end

  assign floor_cap     = floor_on && floor_ready_q && floor_div_q < div_high;
  assign need_floor_o  = floor_need_q;
  assign floor_entry_o = floor_entry_q;

  // ===========================================================================
  // Divider
  // ===========================================================================

  pmc_seq_divider u_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .div_timeout_i(div_timeout_i),
      .issue_i      (div_issue),
      .issue_value_i(want_div),
      .unknown_i    (flip_o && !known_q),
      .req_o        (div_req_o),
      .value_o      (div_value),
      .ack_i        (div_ack_i),
      .ack_value_i  (div_ack_value_i),
      .bad_o        (div_bad_o),
      .wait_o       (div_wait),
      .open_o       (div_open),
      .high_o       (div_high),
      .bound_o      (div_bound),
      .clear_i      (error_clear_i[2]),
      .err_o        (err_div),
      .fire_o       (div_fire)
  );

  // ===========================================================================
  // Rail
  // ===========================================================================

  vsq_t  vsq_low;
  vinv_t vinv_low;
  vsq_t  vsq_high;
  vinv_t vinv_high;
  logic  rail_backoff_ack;

  pmc_seq_rail u_rail (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ack_timeout_i    (ack_timeout_i),
      .ready_timeout_i  (ready_timeout_i),
      .issue_i          (rail_issue),
      .issue_vid_i      (want_vid),
      .issue_vsq_i      (want_vsq),
      .issue_vinv_i     (want_vinv),
      .issue_trim_i     (rail_trim),
      .backoff_i        (backoff_open_q),
      .drop_i           (rail_drop),
      .untrimmed_i      (untrimmed_point),
      .flip_i           (flip_o && known_q),
      .flip_vid_i       (row_shadow_q.vid),
      .flip_vsq_i       (row_shadow_q.vsq),
      .flip_vinv_i      (row_shadow_q.vinv),
      .accept_i         (accept_i),
      .ready_i          (ready_i),
      .ack_i            (ack_i),
      .ack_tag_i        (ack_tag_i),
      .bad_o            (rail_bad_o),
      .queued_o         (rail_queued),
      .queued_vid_o     (rail_vid),
      .queued_trim_o    (rail_trim_o),
      .queued_backoff_o (rail_backoff_o),
      .queued_decrease_o(rail_decrease_o),
      .tag_o            (rail_tag_o),
      .open_o           (rail_open),
      .wait_o           (rail_wait),
      .backoff_ack_o    (rail_backoff_ack),
      .vid_low_o        (vid_low),
      .vsq_low_o        (vsq_low),
      .vinv_low_o       (vinv_low),
      .vid_high_o       (vid_high),
      .vsq_high_o       (vsq_high),
      .vinv_high_o      (vinv_high),
      .force_o          (trim_force),
      .falling_o        (falling_o),
      .error_clear_i    (error_clear_i[1:0]),
      .err_ack_o        (err_ack),
      .err_ready_o      (err_ready),
      .fire_o           (rail_fire)
  );

  // Point known once divider and rail are both acknowledged. Not in the
  // cycle of a flip, which makes a table active that the point was not
  // reached for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
    end else if (!known_q && can_issue && div_at_want && rail_settled && !flip_o) begin
      known_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign div_value_o         = div_value;
  assign rail_pickable_o     = rail_queued && !rail_drop;
  assign rail_vid_o          = rail_vid;
  assign err_ack_o           = err_ack;
  assign err_ready_o         = err_ready;
  assign err_div_o           = err_div;
  assign rail_fire_o         = rail_fire;
  assign div_fire_o          = div_fire;

  assign oppoint_o.known     = known_q;
  assign oppoint_o.vid_low   = vid_low;
  assign oppoint_o.vsq_low   = vsq_low;
  assign oppoint_o.vinv_low  = vinv_low;
  assign oppoint_o.vid_high  = vid_high;
  assign oppoint_o.vsq_high  = vsq_high;
  assign oppoint_o.vinv_high = vinv_high;

  logic idle;

  assign idle = known_q && !checked_i && ready_active_q && div_settled &&
                div_value == row_active_q.divider && rail_settled;

  assign status_o.applied = idle ? goal_entry_q : applied_q;
  assign status_o.target = goal_entry_q;
  assign status_o.busy = goal_valid_q && !idle;
  assign status_o.known = known_q;
  assign status_o.vid_low = vid_low;
  assign status_o.vid_high = vid_high;

  assign trim_o.settled = trim_settled;
  assign trim_o.backoff_ack = rail_backoff_ack;
  assign trim_o.trim = trim;
  assign trim_o.implied = (known_q && goal_vid > vid_low) ? goal_vid - vid_low : '0;
  assign trim_o.untrimmed = trim_force == '0;
  assign trim_o.deeper = trim_deeper;
  assign trim_o.memory = trim_memory;

  // ===========================================================================
  // LDO hold
  // ===========================================================================

  logic ldo_hold_d;
  logic ldo_hold_q;

  assign ldo_hold_d = !known_q || commit_i || checked_i || any_error || want_div > div_high ||
                      status_o.target > status_o.applied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldo_hold_q <= 1'b1;
    end else begin
      ldo_hold_q <= ldo_hold_d;
    end
  end

  assign ldo_hold_o = ldo_hold_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic unused_row;

  assign unused_row = ^{row_active_q.nominal, row_shadow_q.nominal};

  `PMC_ASSERT(FlipOrFail, !(flip_o && fail_o))
  `PMC_ASSERT(TrimOnlyKnown, known_q || trim == '0)
  `PMC_ASSERT(TrimOutsideCommit, !checked_q || !checked_i || trim == '0)
  `PMC_ASSERT(TrimmedRequestKnown, !(rail_issue && trim != '0) || (known_q && !checked_i))
  `PMC_ASSERT(ForceWithinLimit, trim_force <= trim_limit_i)
  `PMC_ASSERT(SettledAtTrim,
              !trim_settled || (vid_low == vid_high && trim_o.implied == vid_t'(trim)))
  `PMC_ASSERT_SEQ(
      BackoffAboveRange,
      backoff_take && !refetch && !trim_zero && ready_active_q |=> trim == '0 || want_vid > $past
      (vid_high))
  `PMC_ASSERT_SEQ(BackoffDropsDecrease, rail_drop |=> !rail_queued)

endmodule
