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
    input logic             grant_valid_i,
    input logic             grant_drop_i,
    input budget_t    [1:0] grant_i,
    input logic       [1:0] droop_busy_i,
    input table_req_t       table_i,
    input logic       [1:0] commit_i,
    input logic       [5:0] error_clear_i,
    input logic             clear_i,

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
  seq_domain_status_t [Domains-1:0] domain_status;
  logic               [Domains-1:0] ack_timeout;
  logic               [Domains-1:0] ready_timeout;
  logic               [Domains-1:0] div_timeout;
  status_count_t                    bad_ack;
  logic                             timeout_event;
  logic                             bad_ack_event;
  logic                             div_timeout_event;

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
      .grant_valid_i      (grant_valid_i),
      .grant_drop_i       (grant_drop_i),
      .grant_i            (grant_i),
      .droop_busy_i       (droop_busy_i),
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

  for (genvar d = 0; d < Domains; d++) begin : gen_answer
    assign answer[d] = commit_rsp[d].done || commit_rsp[d].refused || commit_rsp[d].failed;
  end

  always @(posedge clk_i) begin
    initialized_q <= 1'b1;
    commit_q      <= rst_ni ? commit_i : '0;
    answer_q      <= rst_ni ? answer : '0;
    table_wait_q  <= rst_ni && table_i.valid && !table_rsp.ready;
    table_q       <= table_i;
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
  // Reachability
  // ===========================================================================

  always @(posedge clk_i) begin
    if (initialized_q && rst_ni) begin
      known_reached : cover (oppoint[0].known && domain_status[0].applied != '0);
      commit_after_known : cover (oppoint[1].known && commit_rsp[1].done);
      timeout_while_known : cover (oppoint[0].known && ack_timeout[0]);
    end
  end

endmodule
