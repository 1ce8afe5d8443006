// =============================================================================
// seq_vsafe_harness.sv : two-domain sequencer with free regulator and clocks
// =============================================================================

module seq_vsafe_harness
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // software and allocator side, free within the rules below
    input logic             enable_i,
    input entry_idx_t [1:0] request_i,
    input timeout_t         ack_timeout_i,
    input timeout_t         ready_timeout_i,
    input timeout_t         div_timeout_i,
    input hysteresis_t      hysteresis_i,
    input logic             grant_valid_i,
    input logic             grant_drop_i,
    input budget_t    [1:0] grant_i,
    input logic       [1:0] droop_busy_i,
    input table_req_t       table_i,
    input logic       [1:0] commit_i,
    input logic       [5:0] error_clear_i,
    input logic             clear_i,
    input trim_cmd_e  [1:0] trim_cmd_i,
    input logic       [1:0] trim_enable_i,
    input trim_t      [1:0] trim_limit_i,
    input trim_t      [1:0] trim_backoff_i,
    input logic       [1:0] ldo_bypass_i,
`ifdef LDO_PROOF
    input ldo_cluster_t [1:0]              ldo_cfg_i,
    input logic         [3:0][LdoCmpW-1:0] ldo_cmp_i,
    input mon_code_t    [3:0]              ldo_core_min_i,
    input logic         [7:0]              ldo_warning_i,
    input logic         [3:0]              ldo_emergency_i,
    input vtr_window_t  [1:0]              ldo_window_i,
    input logic         [3:0]              ldo_fault_clear_i,
    input logic         [1:0]              ldo_clear_i,
`endif

    // regulator and clock generator choices
    input logic        vr_req_ready_i,
    input logic        vr_ack_valid_i,
    input rail_t       vr_ack_rail_i,
    input tag_t        vr_ack_tag_i,
    input vid_t  [1:0] rail_next_i,
    input logic  [1:0] div_apply_i,
    input logic  [1:0] div_ack_i,
    input div_t  [1:0] div_ack_value_i
);

  localparam int unsigned Domains = 2;
  localparam int unsigned Entries = 4;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  table_rsp_t                       table_rsp;
  commit_rsp_t        [Domains-1:0] commit_rsp;
  logic               [Domains-1:0] div_req;
  div_t               [Domains-1:0] div_value;
  logic                             vr_req_valid;
  rail_t                            vr_req_rail;
  vid_t                             vr_req_vid;
  tag_t                             vr_req_tag;
  oppoint_t           [Domains-1:0] oppoint;
  budget_t            [Domains-1:0] demand;
  logic               [Domains-1:0] div_failed;
  logic               [Domains-1:0] vid_falling;
  seq_domain_status_t [Domains-1:0] domain_status;
  logic               [Domains-1:0] ack_timeout;
  logic               [Domains-1:0] ready_timeout;
  logic               [Domains-1:0] div_timeout;
  status_count_t                    bad_ack;
  logic                             timeout_event;
  logic                             bad_ack_event;
  logic                             div_timeout_event;
  seq_trim_t          [Domains-1:0] seq_trim;
  logic               [Domains-1:0] ldo_hold;
  logic               [Domains-1:0] ldo_bypass;

  pmc_seq #(
      .NumDomains(Domains),
      .Entries   (Entries)
  ) u_seq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .request_i          (request_i),
      .ack_timeout_i      (ack_timeout_i),
      .ready_timeout_i    (ready_timeout_i),
      .div_timeout_i      (div_timeout_i),
      .hysteresis_i       (hysteresis_i),
      .grant_valid_i      (grant_valid_i),
      .grant_drop_i       (grant_drop_i),
      .grant_i            (grant_i),
      .droop_busy_i       (droop_busy_i),
      .trim_cmd_i         (trim_cmd_i),
      .trim_enable_i      (trim_enable_i),
      .trim_limit_i       (trim_limit_i),
      .trim_backoff_i     (trim_backoff_i),
      .trim_o             (seq_trim),
      .ldo_bypass_i       (ldo_bypass),
      .ldo_hold_o         (ldo_hold),
      .table_i            (table_i),
      .table_o            (table_rsp),
      .commit_i           (commit_i),
      .commit_o           (commit_rsp),
      .error_clear_i      (error_clear_i),
      .clear_i            (clear_i),
      .div_req_o          (div_req),
      .div_value_o        (div_value),
      .div_ack_i          (div_ack_i),
      .div_ack_value_i    (div_ack_value_i),
      .vr_req_valid_o     (vr_req_valid),
      .vr_req_ready_i     (vr_req_ready_i),
      .vr_req_rail_o      (vr_req_rail),
      .vr_req_vid_o       (vr_req_vid),
      .vr_req_tag_o       (vr_req_tag),
      .vr_ack_valid_i     (vr_ack_valid_i),
      .vr_ack_rail_i      (vr_ack_rail_i),
      .vr_ack_tag_i       (vr_ack_tag_i),
      .oppoint_o          (oppoint),
      .demand_o           (demand),
      .div_failed_o       (div_failed),
      .vid_falling_o      (vid_falling),
      .domain_status_o    (domain_status),
      .ack_timeout_o      (ack_timeout),
      .ready_timeout_o    (ready_timeout),
      .div_timeout_o      (div_timeout),
      .bad_ack_o          (bad_ack),
      .timeout_event_o    (timeout_event),
      .bad_ack_event_o    (bad_ack_event),
      .div_timeout_event_o(div_timeout_event)
  );

  // ===========================================================================
  // Reset and register-block rules
  // ===========================================================================

  logic                     initialized_q = 1'b0;
  logic       [Domains-1:0] commit_q;
  logic       [Domains-1:0] answer_q;
  logic                     table_wait_q;
  table_req_t               table_q;
  logic       [Domains-1:0] answer;
  trim_t      [Domains-1:0] limit_q;
  logic       [Domains-1:0] trim_enable_q;
  logic       [Domains-1:0] trim_enable_qq;
  logic       [Domains-1:0] untrimmed_q;
  logic                     reset_q;

  for (genvar d = 0; d < Domains; d++) begin : gen_answer
    assign answer[d] = commit_rsp[d].done || commit_rsp[d].refused || commit_rsp[d].failed;
  end

  always @(posedge clk_i) begin
    initialized_q <= 1'b1;
    commit_q      <= rst_ni ? commit_i : '0;
    answer_q      <= rst_ni ? answer : '0;
    table_wait_q  <= rst_ni && table_i.valid && !table_rsp.ready;
    table_q       <= table_i;
    limit_q       <= trim_limit_i;
    trim_enable_q <= trim_enable_i;
    trim_enable_qq <= trim_enable_q;
    reset_q       <= !rst_ni;
    for (int d = 0; d < Domains; d++) begin
      untrimmed_q[d] <= seq_trim[d].untrimmed;
    end
  end

  always @(posedge clk_i) begin
    if (!initialized_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (commit_i == '0 && !table_i.valid);
    end

    // short timeouts so that every timeout is reachable
    assume (ack_timeout_i <= timeout_t'(6) && ready_timeout_i <= timeout_t'(6) &&
            div_timeout_i <= timeout_t'(6));

    // table bus: held until ready, small addresses, no write to a pending shadow
    if (table_wait_q) begin
      assume (table_i == table_q);
    end
    if (table_i.valid) begin
      assume (table_i.address[11:7] == '0 && table_i.address[5:3] == '0);
      assume (!table_i.write || !commit_i[table_i.address[6]]);
    end

    // trim commands: the five codes that pmc_vtr can drive
    for (int d = 0; d < Domains; d++) begin
      assume (trim_cmd_i[d] inside {TrimKeep, TrimLower, TrimRaise, TrimBackoff, TrimClear});
    end

    // trim settings: B from 1 to 31, and L written only while trimming of the
    // domain has been disabled for a cycle and the range is untrimmed
    for (int d = 0; d < Domains; d++) begin
      assume (trim_backoff_i[d] != '0);
      if (initialized_q && trim_limit_i[d] != limit_q[d]) begin
        assume (reset_q || (!trim_enable_q[d] && !trim_enable_qq[d] && untrimmed_q[d]));
      end
    end

    // a commit stays pending until answered and drops after the answer
    for (int d = 0; d < Domains; d++) begin
      if (commit_q[d] && !answer_q[d]) begin
        assume (commit_i[d]);
      end
      if (answer_q[d]) begin
        assume (!commit_i[d]);
      end
    end
  end

  // ===========================================================================
  // Regulator: rails move towards the newest accepted VID, newest acknowledged
  // ===========================================================================

  // The rail and clock models are not reset with the sequencer.
  vid_t [Domains-1:0] rail_vid_q;
  vid_t [Domains-1:0] rail_target_q;
  tag_t [Domains-1:0] rail_tag_q;
  logic [Domains-1:0] rail_busy_q;
  div_t [Domains-1:0] div_actual_q;
  div_t [Domains-1:0] div_pending_q;
  logic [Domains-1:0] div_pending_valid_q;
  logic [Domains-1:0] div_wait_ack_q;

  for (genvar d = 0; d < Domains; d++) begin : gen_models
    logic accepted;
    vid_t target;
    vid_t low;
    vid_t high;

    assign accepted = vr_req_valid && vr_req_ready_i && vr_req_rail == rail_t'(d);
    assign target   = accepted ? vr_req_vid : rail_target_q[d];
    assign low      = (rail_vid_q[d] < target) ? rail_vid_q[d] : target;
    assign high     = (rail_vid_q[d] < target) ? target : rail_vid_q[d];

    always @(posedge clk_i) begin
      if (initialized_q) begin
        if (rail_busy_q[d] || accepted) begin
          assume (rail_next_i[d] >= low && rail_next_i[d] <= high);
        end else begin
          assume (rail_next_i[d] == rail_vid_q[d]);
        end
        if (vr_ack_valid_i && vr_ack_rail_i == rail_t'(d)) begin
          assume (rail_busy_q[d] && vr_ack_tag_i == rail_tag_q[d] &&
                  rail_vid_q[d] == rail_target_q[d]);
        end
        if (div_ack_i[d]) begin
          assume (div_wait_ack_q[d] && div_ack_value_i[d] == div_actual_q[d]);
        end
      end

      rail_vid_q[d] <= rail_next_i[d];
      if (vr_ack_valid_i && vr_ack_rail_i == rail_t'(d)) begin
        rail_busy_q[d] <= 1'b0;
      end
      if (accepted) begin
        rail_target_q[d] <= vr_req_vid;
        rail_tag_q[d]    <= vr_req_tag;
        rail_busy_q[d]   <= 1'b1;
      end

      if (div_ack_i[d]) begin
        div_wait_ack_q[d] <= 1'b0;
      end
      if (div_apply_i[d] && div_pending_valid_q[d]) begin
        div_actual_q[d]        <= div_pending_q[d];
        div_pending_valid_q[d] <= 1'b0;
        div_wait_ack_q[d]      <= 1'b1;
      end
      if (div_req[d]) begin
        div_pending_q[d]       <= div_value[d];
        div_pending_valid_q[d] <= 1'b1;
        div_wait_ack_q[d]      <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (initialized_q && vr_ack_valid_i) begin
      assume (vr_ack_rail_i < rail_t'(Domains));
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // The checks below tie the checker's table copies and envelopes to the RAM
  // model, the store and the domains, so that k-induction closes. They are
  // assertions of the proof, never assumptions.

  typedef logic [15:0] pair_t;

  localparam int unsigned CheckLast = Entries + 2;

  pair_t [2:0][7:0] ram_pair;

  for (genvar m = 0; m < 3; m++) begin : gen_ram_view
    for (genvar r = 0; r < 8; r++) begin : gen_row
      assign ram_pair[m][r] = u_seq.u_store.gen_ram[m].u_ram.memory_q[r];
    end
  end

  // table minimum as the checker computes it
  function automatic logic [8:0] table_minimum(vid_t [Entries-1:0] vid, div_t [Entries-1:0] div,
                                               div_t bound);
    table_minimum = 9'h100;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (div[e] >= bound) begin
        table_minimum = {1'b0, vid[e]};
      end
    end
  endfunction

  // store and channel state in range
  always @(posedge clk_i) begin
    if (initialized_q && rst_ni) begin
      domains_in_range : assert (u_seq.u_store.job_domain_q < 4'(Domains) &&
                                 u_seq.u_store.fetch_pointer_q < 4'(Domains) &&
                                 u_seq.u_store.fetch_domain_q < 4'(Domains) &&
                                 u_seq.channel_pointer_q < 4'(Domains) &&
                                 u_seq.channel_domain_q < 4'(Domains));
      table_entry_in_range : assert (u_seq.u_store.job_q != pmc_seq_pkg::JobTable ||
                                     u_seq.u_store.table_entry_q < entry_idx_t'(Entries));
      count_in_range : assert (
          u_seq.u_store.job_q == pmc_seq_pkg::JobNone  ? u_seq.u_store.count_q <= 6'(CheckLast + 1) :
          u_seq.u_store.job_q == pmc_seq_pkg::JobTable ? u_seq.u_store.count_q <= 6'd3 :
                                                         u_seq.u_store.count_q <= 6'(CheckLast));
    end
  end

  for (genvar d = 0; d < Domains; d++) begin : gen_invariant
    logic                valid;
    logic                checked;
    logic                done;
    logic                checking;
    logic                copying;
    logic [5:0]          count;
    logic [1:0]          goal;
    vid_t                vid_low;
    div_t                div_high;
    vid_t  [Entries-1:0] table_vid;
    div_t  [Entries-1:0] table_div;
    vid_t  [Entries-1:0] checked_vid;
    div_t  [Entries-1:0] checked_div;
    pair_t [Entries-1:0] active_pair;
    pair_t [Entries-1:0] shadow_pair;
    pair_t               fetch_pair;
    logic                bank;

    assign bank       = u_seq.u_store.bank_q[d];
    assign valid      = u_seq.u_store.valid_q[d];
    assign checked    = u_seq.u_store.checked_q[d];
    assign done       = u_seq.u_store.done_q[d];
    assign count      = u_seq.u_store.count_q;
    assign checking   = u_seq.u_store.job_q == pmc_seq_pkg::JobCheck &&
                        u_seq.u_store.job_domain_q == 4'(d);
    assign copying    = u_seq.u_store.job_q == pmc_seq_pkg::JobCopy &&
                        u_seq.u_store.job_domain_q == 4'(d);
    assign goal       = u_seq.gen_domain[d].u_domain.goal_entry_q[1:0];
    assign vid_low    = u_seq.gen_domain[d].u_domain.u_rail.vid_low_q;
    assign div_high   = u_seq.gen_domain[d].u_domain.u_divider.div_high_q;
    assign fetch_pair = u_seq.u_store.data_o[15:0];

    logic  known;
    trim_t in_force;
    trim_t trim;

    assign known = u_seq.gen_domain[d].u_domain.known_q;
    assign in_force = u_seq.gen_domain[d].u_domain.u_rail.force_q;
    assign trim  = u_seq.gen_domain[d].u_domain.u_trim.trim_q;

    // Bank b of domain d sits in RAM d + b at row 4b + e. The table that the
    // store holds active is the checker's copy, or the checked rows in the
    // cycle of the done answer, before the checker takes them over.
    for (genvar e = 0; e < Entries; e++) begin : gen_entry
      assign checked_vid[e] = u_seq.u_vsafe.checked_vid_q[d][e];
      assign checked_div[e] = u_seq.u_vsafe.checked_div_q[d][e];
      assign table_vid[e]   = done ? checked_vid[e] : u_seq.u_vsafe.active_vid_q[d][e];
      assign table_div[e]   = done ? checked_div[e] : u_seq.u_vsafe.active_div_q[d][e];
      assign active_pair[e] = bank ? ram_pair[d+1][4+e] : ram_pair[d][e];
      assign shadow_pair[e] = bank ? ram_pair[d][e] : ram_pair[d+1][4+e];

      always @(posedge clk_i) begin
        if (initialized_q && rst_ni) begin
          // tables against the RAM
          active_in_ram : assert (!valid || active_pair[e] == {table_div[e], table_vid[e]});
          checked_in_ram : assert (!checked || shadow_pair[e] == {checked_div[e], checked_vid[e]});
          captured_in_ram : assert (!checking || count < 6'(e + 2) ||
                                    shadow_pair[e] == {checked_div[e], checked_vid[e]});

          // trim memory, cleared on every L write
          memory_limit : assert (u_seq.gen_domain[d].u_domain.u_trim.memory_q[e] <= trim_limit_i[d]);

          // VID mirror
          column_tracked : assert (!valid ||
                                   u_seq.u_store.gen_domain[d].gen_vid_column.column_q[e] ==
                                   table_vid[e]);
          staged_tracked_vid : assert (!checked ||
                                       u_seq.u_store.gen_domain[d].gen_vid_column.staged_q[e] ==
                                       checked_vid[e]);
          if (checking && count >= 6'(e + 2)) begin
            staged_captured_vid : assert (u_seq.u_store.gen_domain[d].gen_vid_column.staged_q[e] ==
                                          checked_vid[e]);
          end

          // row rules of the commit check
          active_vid_max : assert (!valid || table_vid[e] <= vid_t'(VidMax));
          checked_vid_max : assert (!checked || checked_vid[e] <= vid_t'(VidMax));
          if (checking && !u_seq.u_store.check_bad_q && count >= 6'(e + 2)) begin
            captured_vid_max : assert (checked_vid[e] <= vid_t'(VidMax));
            if (e > 0) begin
              captured_ordered : assert (checked_vid[(e+Entries-1)%Entries] <= checked_vid[e] &&
                                         checked_div[(e+Entries-1)%Entries] <= checked_div[e]);
            end
            if (count == 6'(e + 2) || (e == Entries - 1 && count > 6'(e + 2))) begin
              captured_last : assert (u_seq.u_store.check_vid_q == checked_vid[e] &&
                                      u_seq.u_store.check_div_q == checked_div[e]);
            end
          end
          if (e + 1 < Entries) begin
            active_ordered : assert (!valid || (table_vid[e] <= table_vid[(e+1)%Entries] &&
                                                table_div[e] <= table_div[(e+1)%Entries]));
            checked_ordered : assert (!checked || (checked_vid[e] <= checked_vid[(e+1)%Entries] &&
                                                   checked_div[e] <= checked_div[(e+1)%Entries]));
          end
        end
      end
    end

    always @(posedge clk_i) begin
      if (initialized_q && rst_ni) begin
        // commit state
        valid_tracked : assert (valid == (u_seq.u_vsafe.active_valid_q[d] || done));
        known_valid : assert (!u_seq.gen_domain[d].u_domain.known_q || valid);
        entries_in_range : assert (
            u_seq.gen_domain[d].u_domain.goal_entry_q < entry_idx_t'(Entries) &&
            u_seq.gen_domain[d].u_domain.held_entry_q < entry_idx_t'(Entries));
        div0_tracked : assert (!valid || u_seq.u_store.div0_q[d] == table_div[0]);
        staged_tracked : assert (!checked || u_seq.u_store.staged_div0_q[d] == checked_div[0]);
        checked_idle : assert (!(checked && (copying || (checking && count != 6'(CheckLast)))));
        checking_open : assert (!checking || (!u_seq.u_store.copy_want_q[d] &&
                                              !u_seq.u_store.answered_q[d] && !answer_q[d]));
        checked_open : assert (!checked || (!u_seq.u_store.copy_want_q[d] &&
                                            !u_seq.u_store.answered_q[d] && !answer_q[d] &&
                                            commit_q[d]));
        checking_pending : assert (!checking || count == '0 || commit_q[d]);

        // checker rail envelope against the domain
        rail_open_tracked : assert (u_seq.u_vsafe.rail_open_q[d] ==
                                    u_seq.gen_domain[d].u_domain.u_rail.rail_open_q);
        rail_tag_tracked : assert (u_seq.u_vsafe.rail_tag_q[d] ==
                                   u_seq.gen_domain[d].u_domain.u_rail.tag_newest_q);
        rail_newest_tracked : assert (u_seq.u_vsafe.rail_newest_q[d] ==
                                      u_seq.gen_domain[d].u_domain.u_rail.accepted_vid_q);
        rail_low_tracked : assert (vid_low <= u_seq.u_vsafe.rail_low_q[d]);
        queued_above_low : assert (!u_seq.gen_domain[d].u_domain.u_rail.rail_queued_q ||
                                   vid_low <= u_seq.gen_domain[d].u_domain.u_rail.rail_vid_q);
        accepted_above_low : assert (!u_seq.gen_domain[d].u_domain.u_rail.rail_open_q ||
                                     vid_low <= u_seq.gen_domain[d].u_domain.u_rail.accepted_vid_q);
        queued_vid_max : assert (!u_seq.gen_domain[d].u_domain.u_rail.rail_queued_q ||
                                 u_seq.gen_domain[d].u_domain.u_rail.rail_vid_q <= vid_t'(VidMax));
        rail_wait_open : assert (!u_seq.gen_domain[d].u_domain.u_rail.rail_wait_q ||
                                 u_seq.gen_domain[d].u_domain.u_rail.rail_open_q);
        if (u_seq.channel_valid_q && u_seq.channel_domain_q == 4'(d)) begin
          channel_tracked : assert (u_seq.gen_domain[d].u_domain.u_rail.rail_queued_q &&
                                    u_seq.channel_vid_q == u_seq.gen_domain[d].u_domain.u_rail.rail_vid_q &&
                                    u_seq.channel_tag_q == u_seq.gen_domain[d].u_domain.u_rail.tag_next_q);
        end

        // checker divider bound against the domain
        if (u_seq.gen_domain[d].u_domain.u_divider.div_req_q) begin
          div_previous_tracked : assert (
              u_seq.u_vsafe.div_newest_q[d] == u_seq.gen_domain[d].u_domain.u_divider.div_prev_value_q &&
              u_seq.u_vsafe.div_open_q[d] == u_seq.gen_domain[d].u_domain.u_divider.div_prev_open_q);
          div_request_open : assert (u_seq.gen_domain[d].u_domain.u_divider.div_open_q &&
                                     u_seq.gen_domain[d].u_domain.u_divider.div_wait_q);
          div_previous_high : assert (!u_seq.gen_domain[d].u_domain.u_divider.div_prev_open_q ||
                                      u_seq.gen_domain[d].u_domain.u_divider.div_prev_value_q <= div_high);
        end else begin
          div_tracked : assert (
              u_seq.u_vsafe.div_newest_q[d] == u_seq.gen_domain[d].u_domain.u_divider.div_value_q &&
              u_seq.u_vsafe.div_open_q[d] == u_seq.gen_domain[d].u_domain.u_divider.div_open_q);
        end
        div_wait_open : assert (!u_seq.gen_domain[d].u_domain.u_divider.div_wait_q ||
                                u_seq.gen_domain[d].u_domain.u_divider.div_open_q);
        div_high_tracked : assert (u_seq.u_vsafe.div_high_q[d] <= div_high);
        if (!u_seq.gen_domain[d].u_domain.u_divider.div_open_q &&
            !u_seq.gen_domain[d].u_domain.u_divider.div_req_q &&
            div_high == u_seq.gen_domain[d].u_domain.u_divider.div_value_q) begin
          div_settled_agree : assert (u_seq.u_vsafe.div_high_q[d] == div_high);
        end
        if (known) begin
          div_high_equal : assert (
              div_high == (u_seq.gen_domain[d].u_domain.u_divider.div_req_q &&
                           u_seq.gen_domain[d].u_domain.u_divider.div_value_q >
                           u_seq.u_vsafe.div_high_q[d] ?
                           u_seq.gen_domain[d].u_domain.u_divider.div_value_q :
                           u_seq.u_vsafe.div_high_q[d]));
        end

        // fetched rows
        ready_active_fetched : assert (!(u_seq.gen_domain[d].u_domain.ready_active_q &&
                                         u_seq.gen_domain[d].u_domain.need_active_q));
        ready_shadow_fetched : assert (!(u_seq.gen_domain[d].u_domain.ready_shadow_q &&
                                         u_seq.gen_domain[d].u_domain.need_shadow_q));
        if (u_seq.u_store.fetch_valid_q && u_seq.u_store.fetch_domain_q == 4'(d)) begin
          if (!u_seq.u_store.fetch_shadow_q && !u_seq.u_store.fetch_floor_q &&
              !u_seq.gen_domain[d].u_domain.need_active_q &&
              valid) begin
            active_fetch : assert (fetch_pair == {table_div[goal], table_vid[goal]});
          end
          if (u_seq.u_store.fetch_shadow_q && !u_seq.gen_domain[d].u_domain.need_shadow_q &&
              checked && u_seq.gen_domain[d].u_domain.checked_q) begin
            shadow_fetch : assert (fetch_pair == {checked_div[goal], checked_vid[goal]});
          end
        end
        active_row : assert (!u_seq.gen_domain[d].u_domain.ready_active_q || !valid ||
                             u_seq.gen_domain[d].u_domain.row_active_q[15:0] ==
                             {table_div[goal], table_vid[goal]});
        shadow_row : assert (!u_seq.gen_domain[d].u_domain.ready_shadow_q || !checked ||
                             !u_seq.gen_domain[d].u_domain.checked_q ||
                             u_seq.gen_domain[d].u_domain.row_shadow_q[15:0] ==
                             {checked_div[goal], checked_vid[goal]});

        // the domain's own range, and every request that can still set it,
        // is safe for the table it holds active, less the trim it carries
        domain_safe : assert (!known ||
                              {1'b0, vid_low} + 9'(in_force) >= table_minimum(table_vid, table_div,
                                                                           div_high));
        domain_safe_checker : assert (
            !known || !u_seq.u_vsafe.active_valid_q[d] ||
            {1'b0, vid_low} + 9'(in_force) >= table_minimum(u_seq.u_vsafe.active_vid_q[d],
                                                         u_seq.u_vsafe.active_div_q[d], div_high));
        queued_safe : assert (!known || !u_seq.gen_domain[d].u_domain.u_rail.rail_queued_q ||
                              {1'b0, u_seq.gen_domain[d].u_domain.u_rail.rail_vid_q} + 9'(u_seq.gen_domain[d].u_domain.u_rail.rail_trim_q) >=
                              table_minimum(table_vid, table_div, div_high));
        accepted_safe : assert (!known || !u_seq.gen_domain[d].u_domain.u_rail.rail_open_q ||
                                {1'b0, u_seq.gen_domain[d].u_domain.u_rail.accepted_vid_q} + 9'(u_seq.gen_domain[d].u_domain.u_rail.accepted_trim_q) >=
                                table_minimum(table_vid, table_div, div_high));

        // trim in force of the checker against the domain
        force_tracked : assert (u_seq.u_vsafe.force_q[d] <= in_force);
        checker_safe : assert (
            !known || !u_seq.u_vsafe.active_valid_q[d] ||
            {1'b0, u_seq.u_vsafe.rail_low_q[d]} + 9'(u_seq.u_vsafe.force_q[d]) >=
            table_minimum(u_seq.u_vsafe.active_vid_q[d], u_seq.u_vsafe.active_div_q[d], div_high));
        newest_trim_tracked : assert (u_seq.u_vsafe.rail_newest_trim_q[d] == u_seq.gen_domain[d].u_domain.u_rail.accepted_trim_q);
        trim_known : assert (known || (in_force == '0 && u_seq.gen_domain[d].u_domain.u_rail.rail_trim_q == '0 &&
                                       u_seq.gen_domain[d].u_domain.u_rail.accepted_trim_q == '0 && trim == '0));
        trim_limit : assert (trim <= trim_limit_i[d] && in_force <= trim_limit_i[d]);
        trim_within_vid : assert (!known || !valid || vid_t'(trim) <= table_vid[goal]);
        if (u_seq.channel_valid_q && u_seq.channel_domain_q == 4'(d)) begin
          channel_trim_tracked : assert (u_seq.channel_trim_q == u_seq.gen_domain[d].u_domain.u_rail.rail_trim_q);
        end

        // VID mirror and floor row against the tables
        floor_entry_in_range : assert (u_seq.gen_domain[d].u_domain.floor_entry_q < entry_idx_t'(Entries));
        floor_row : assert (!u_seq.gen_domain[d].u_domain.floor_ready_q || !valid ||
                            u_seq.gen_domain[d].u_domain.floor_div_q == table_div[u_seq.gen_domain[d].u_domain.floor_entry_q[1:0]]);
        if (u_seq.u_store.fetch_valid_q && u_seq.u_store.fetch_domain_q == 4'(d) &&
            u_seq.u_store.fetch_floor_q && !u_seq.gen_domain[d].u_domain.floor_need_q && valid) begin
          floor_fetch : assert (fetch_pair == {table_div[u_seq.gen_domain[d].u_domain.floor_entry_q[1:0]],
                                               table_vid[u_seq.gen_domain[d].u_domain.floor_entry_q[1:0]]});
        end
      end
    end
  end

  // ===========================================================================
  // LDO control of two cores per domain
  // ===========================================================================

`ifdef LDO_PROOF
  localparam int unsigned Cores = 2;
  localparam int unsigned LdoW  = $bits(ldo_core_status_t) * Domains * Cores + 6 * Domains * 32 + 1;

  logic             [Domains*Cores-1:0][LegW-1:0] ldo_legs;
  logic             [Domains*Cores-1:0][VidW-1:0] ldo_vref;
  logic             [      Domains-1:0]           ldo_transfer_ok;
  ldo_core_t        [Domains*Cores-1:0]           ldo_core;
  logic             [         LdoW-1:0]           ldo_status;
  ldo_core_status_t [Domains*Cores-1:0]           ldo_core_status;

  pmc_ldo #(
      .NumClusters    (Domains),
      .CoresPerCluster(Cores)
  ) u_ldo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (ldo_cfg_i),
      .cmp_i          (ldo_cmp_i),
      .hint_i         ('0),
      .core_min_i     (ldo_core_min_i),
      .warning_i      (ldo_warning_i),
      .emergency_now_i(ldo_emergency_i),
      .window_i       (ldo_window_i),
      .oppoint_i      (oppoint),
      .hold_i         (ldo_hold),
      .fault_clear_i  (ldo_fault_clear_i),
      .clear_i        (ldo_clear_i),
      .legs_o         (ldo_legs),
      .vref_o         (ldo_vref),
      .transfer_ok_o  (ldo_transfer_ok),
      .bypass_o       (ldo_bypass),
      .core_o         (ldo_core),
      .status_o       (ldo_status)
  );

  assign ldo_core_status = ldo_status[LdoW-1-:$bits(ldo_core_status_t)*Domains*Cores];

  // settings as the register block lets them through
  ldo_trim_t [Domains-1:0] ldo_limit_q;
  logic      [Domains-1:0] ldo_enable_q;
  logic      [Domains-1:0] ldo_bypass_q;
  vid_t      [Domains-1:0] vid_low_q;
  trim_t     [Domains-1:0] force_q;
  logic      [Domains-1:0] known_q;

  for (genvar d = 0; d < Domains; d++) begin : gen_ldo_history
    always @(posedge clk_i) begin
      ldo_limit_q[d]  <= ldo_cfg_i[d].limit;
      ldo_enable_q[d] <= ldo_cfg_i[d].enable;
      ldo_bypass_q[d] <= ldo_bypass[d];
      vid_low_q[d]    <= oppoint[d].vid_low;
      force_q[d]      <= u_seq.gen_domain[d].u_domain.u_rail.force_q;
      known_q[d]      <= rst_ni && oppoint[d].known;
    end
  end

  always @(posedge clk_i) begin
    for (int d = 0; d < Domains; d++) begin
      assume (ldo_cfg_i[d].lower <= ldo_cfg_i[d].upper && ldo_cfg_i[d].coarse != '0 &&
              ldo_cfg_i[d].ramp != '0 && ldo_cfg_i[d].boost_window inside {[1:4]} &&
              ldo_cfg_i[d].boost_threshold != '0);
      if (initialized_q && ldo_cfg_i[d].limit != ldo_limit_q[d]) begin
        assume (reset_q || (!ldo_enable_q[d] && ldo_bypass_q[d]));
      end

      // pmc_vtr ends a window only while the domain is settled
      if (ldo_window_i[d].last) begin
        assume (seq_trim[d].settled && ldo_window_i[d].restart);
      end
    end
  end

  // Each core's reference is registered from R_low of the cycle before, so
  // it is held against the domain's trim in force of that cycle.
  for (genvar k = 0; k < Domains * Cores; k++) begin : gen_ldo_core
    localparam int unsigned D = k / Cores;

    ldo_trim_t trim;
    ldo_mode_e mode;

    assign trim = ldo_core_status[k].trim;
    assign mode = ldo_core_status[k].mode;

    always @(posedge clk_i) begin
      if (initialized_q && rst_ni && !reset_q) begin
        ldo_trim_limit : assert (trim <= ldo_limit_q[D]);
        ldo_reference_above_zero : assert (!ldo_core[k].regulating || vid_low_q[D] >= vid_t'(trim));
        ldo_reference_safe : assert (
            !ldo_core[k].regulating || !known_q[D] || !oppoint[D].known ||
            !u_seq.u_vsafe.active_valid_q[D] ||
            {1'b0, ldo_vref[k]} + 9'(trim) + 9'(force_q[D]) >=
            table_minimum(u_seq.u_vsafe.active_vid_q[D], u_seq.u_vsafe.active_div_q[D],
                          u_seq.u_vsafe.div_high_q[D]));
        ldo_reference_tracked : assert (ldo_vref[k] == vid_low_q[D] - vid_t'(trim) ||
                                        vid_low_q[D] < vid_t'(trim));
        ldo_untrimmed_outside : assert (mode == LdoRegulate || trim == '0);
        ldo_raise_at_rail : assert (!oppoint[D].known || !u_seq.u_vsafe.gen_domain[D].raise ||
                                    (mode == LdoBypass && trim == '0));
`ifdef LDO_LIMIT_ZERO
        ldo_never_regulates : assert (!ldo_core[k].regulating && trim == '0);
`endif
      end
    end
  end

`ifdef LDO_LIMIT_ZERO
  always @(posedge clk_i) begin
    for (int d = 0; d < Domains; d++) begin
      assume (ldo_cfg_i[d].limit == '0);
    end
  end
`endif

  // a core of domain 0 has regulated since reset
  logic ldo_regulated_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ldo_regulated_q <= 1'b0;
    end else if (oppoint[0].known && ldo_core[0].regulating) begin
      ldo_regulated_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (initialized_q && rst_ni) begin
      ldo_regulating : cover (oppoint[0].known && ldo_core[0].regulating && ldo_core[1].regulating);
      ldo_raise_after_regulation : cover (oppoint[0].known && u_seq.u_vsafe.gen_domain[0].raise &&
                                          ldo_regulated_q);
    end
  end
`else
  assign ldo_bypass = ldo_bypass_i;
`endif

  // ===========================================================================
  // Trim limit held at zero
  // ===========================================================================

  // With L = 0 the property of release 1.0 holds as it was stated, with no
  // trim allowance.
`ifdef TRIM_LIMIT_ZERO
  for (genvar d = 0; d < Domains; d++) begin : gen_untrimmed
    always @(posedge clk_i) begin
      assume (trim_limit_i[d] == '0);
      if (initialized_q && rst_ni) begin
        released_safe : assert (
            !oppoint[d].known || !u_seq.u_vsafe.active_valid_q[d] ||
            {1'b0, u_seq.u_vsafe.rail_low_q[d]} >=
            table_minimum(u_seq.u_vsafe.active_vid_q[d], u_seq.u_vsafe.active_div_q[d],
                          u_seq.u_vsafe.div_high_q[d]));
      end
    end
  end
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

`ifndef LDO_PROOF
  always @(posedge clk_i) begin
    if (initialized_q && rst_ni) begin
      known_reached : cover (oppoint[0].known && domain_status[0].applied != '0);
      commit_after_known : cover (oppoint[1].known && commit_rsp[1].done);
      timeout_while_known : cover (oppoint[0].known && ack_timeout[0]);
      decrease_while_known : cover (oppoint[0].known && vid_falling[0]);
      trimmed_settled : cover (oppoint[0].known && seq_trim[0].settled && seq_trim[0].trim != '0);
      backoff_acknowledged : cover (oppoint[0].known && seq_trim[0].backoff_ack);
      memory_deeper : cover (oppoint[0].known && seq_trim[0].deeper);
      ldo_hold_released : cover (oppoint[0].known && !ldo_hold[0]);
      table_wait_worst : cover (u_seq.u_store.table_waiting &&
                                u_seq.u_store.table_wait_q == 5'(2 * (Entries + 3) + 3));
    end
  end
`endif

endmodule
