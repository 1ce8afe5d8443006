// =============================================================================
// pmc_sbx.sv : socket budget exchange between the sockets of a board
// =============================================================================

module pmc_sbx
  import pmc_pkg::budget_t;
  import pmc_sbx_pkg::*;
#(
    // cycles from reset until raises may go out with members still joining
    parameter  int unsigned Hold   = ResetHold,
    localparam int unsigned BeatW  = 64,
    localparam int unsigned BodyW  = 56,
    localparam int unsigned EventW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input socket_t       socket_i,
    input socket_count_t count_i,
    input sbx_cfg_t      cfg_i,

    output logic             tx_tvalid_o,
    input  logic             tx_tready_i,
    output logic [BeatW-1:0] tx_tdata_o,

    input  logic             rx_tvalid_i,
    output logic             rx_tready_o,
    input  logic [BeatW-1:0] rx_tdata_i,

    input  budget_t average_i,
    input  budget_t demand_i,
    output budget_t ceiling_o,
    output logic    active_o,

    output sbx_status_t status_o
);

  `include "pmc_assert.svh"

  typedef logic [LeaseExpW-1:0]  lease_t;
  typedef logic [PeriodExpW-1:0] period_t;
  typedef logic [RetryW-1:0]     retry_t;

  localparam lease_t    LeaseLow  = 5'd11;
  localparam sbx_time_t AgeMax    = '1;

  // ===========================================================================
  // Straps and settings
  // ===========================================================================

  // Settings arrive checked by the register block. Out-of-range values are
  // clamped into the register ranges here, so the unit keeps its invariants
  // whatever it is given.
  socket_count_t count;
  logic          active;
  logic          coordinator;

  assign count       = (count_i >= 3'd1 && count_i <= 3'd4) ? count_i : 3'd1;
  assign active      = count > 3'd1;
  assign coordinator = active && socket_i == '0;

  budget_t [NumSockets-1:0] floor_in;
  budget_t [NumSockets-1:0] cap_in;

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      floor_in[s] = (cfg_i.floor[s] < FloorMin) ? FloorMin : cfg_i.floor[s];
      cap_in[s]   = (cfg_i.cap[s] < floor_in[s]) ? floor_in[s] : cfg_i.cap[s];
    end
  end

  logic                     enable_q;
  period_t                  period_q;
  lease_t                   lease_q;
  retry_t                   retry_q;
  board_t                   board_q;
  budget_t [NumSockets-1:0] floor_q;
  budget_t [NumSockets-1:0] cap_q;
  logic                     clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      period_q <= PeriodReset;
      lease_q  <= LeaseReset;
      retry_q  <= RetryReset;
      board_q  <= BoardReset;
      floor_q  <= {NumSockets{FloorMin}};
      cap_q    <= {NumSockets{CapReset}};
      clear_q  <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable && active;
      period_q <= (cfg_i.period < PeriodMin) ? PeriodMin :
                  (cfg_i.period > PeriodMax) ? PeriodMax : cfg_i.period;
      lease_q  <= (cfg_i.lease < LeaseLow) ? LeaseLow :
                  (cfg_i.lease > LeaseMax) ? LeaseMax : cfg_i.lease;
      retry_q  <= (cfg_i.retry < RetryMin) ? RetryMin : cfg_i.retry;
      board_q  <= cfg_i.board;
      floor_q  <= floor_in;
      cap_q    <= cap_in;
      clear_q <= cfg_i.clear;
    end
  end

  // ===========================================================================
  // Cycle count and reset age
  // ===========================================================================

  sbx_time_t time_q;
  sbx_time_t age_q;
  logic      boundary;
  logic      drain;
  logic      hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      age_q  <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      if (age_q != AgeMax) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  assign boundary = (time_q & ((sbx_time_t'(1) << period_q) - 1'b1)) == '0;
  assign drain    = age_q <= sbx_time_t'(LinkBound);
  assign hold     = age_q < sbx_time_t'(Hold);

  // ===========================================================================
  // Link
  // ===========================================================================

  logic             offer_valid;
  logic [BodyW-1:0] offer_body;
  logic             offer_ready;
  logic             rx_member;
  logic             rx_coord;
  logic [BodyW-1:0] rx_body;
  logic             drop;

  pmc_sbx_link u_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .socket_i     (socket_i),
      .count_i      (count),
      .enable_i     (enable_q),
      .rx_tvalid_i  (rx_tvalid_i),
      .rx_tready_o  (rx_tready_o),
      .rx_tdata_i   (rx_tdata_i),
      .tx_tvalid_o  (tx_tvalid_o),
      .tx_tready_i  (tx_tready_i),
      .tx_tdata_o   (tx_tdata_o),
      .offer_valid_i(offer_valid),
      .offer_body_i (offer_body),
      .offer_ready_o(offer_ready),
      .to_member_o  (rx_member),
      .to_coord_o   (rx_coord),
      .body_o       (rx_body),
      .drop_o       (drop)
  );

  // ===========================================================================
  // Member
  // ===========================================================================

  logic             member_valid;
  logic [BodyW-1:0] member_body;
  logic             member_offer;
  logic [BodyW-1:0] member_offer_body;
  logic             member_ready;
  logic             local_valid;
  logic [BodyW-1:0] local_body;
  budget_t          ceiling;
  budget_t          floor_applied;
  logic             resynced;
  logic             lease_live;
  logic             lost;
  number_t          epoch;
  number_t          next_seq;
  number_t          report_no;
  logic             member_grant;
  logic             member_loss;

  // socket 0 hears its coordinator inside the unit
  assign member_valid = coordinator ? local_valid : rx_member;
  assign member_body  = coordinator ? local_body : rx_body;

  pmc_sbx_member u_member (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .socket_i     (socket_i),
      .enable_i     (enable_q),
      .period_i     (period_q),
      .time_i       (time_q),
      .boundary_i   (boundary),
      .average_i    (average_i),
      .demand_i     (demand_i),
      .beat_valid_i (member_valid),
      .beat_i       (member_body),
      .offer_valid_o(member_offer),
      .offer_body_o (member_offer_body),
      .offer_ready_i(member_ready),
      .ceiling_o    (ceiling),
      .floor_o      (floor_applied),
      .resynced_o   (resynced),
      .lease_live_o (lease_live),
      .lost_o       (lost),
      .epoch_o      (epoch),
      .next_seq_o   (next_seq),
      .report_no_o  (report_no),
      .grant_o      (member_grant),
      .loss_o       (member_loss)
  );

  // ===========================================================================
  // Path from the own member to the coordinator
  // ===========================================================================

  // The own member's message waits here while the input delivers a member
  // message. Its spacing keeps this one place enough.
  logic             inner_valid_q;
  logic [BodyW-1:0] inner_body_q;
  logic             inner_take;
  logic             coord_valid;
  logic [BodyW-1:0] coord_body;
  logic             coord_enable;

  assign coord_enable = enable_q && coordinator;
  assign inner_take   = inner_valid_q && !rx_coord;
  assign member_ready = coordinator ? !inner_valid_q : offer_ready;
  assign coord_valid  = rx_coord || inner_valid_q;
  assign coord_body   = rx_coord ? rx_body : inner_body_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_valid_q <= 1'b0;
      inner_body_q  <= '0;
    end else if (!coord_enable) begin
      inner_valid_q <= 1'b0;
    end else if (member_offer && member_ready) begin
      inner_valid_q <= 1'b1;
      inner_body_q  <= member_offer_body;
    end else if (inner_take) begin
      inner_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Coordinator
  // ===========================================================================

  logic                                coord_offer;
  logic [BodyW-1:0]                    coord_offer_body;
  board_t                              board_in_force;
  sbx_socket_status_t [NumSockets-1:0] sockets;
  logic [EventW-1:0]                   retries;
  logic [EventW-1:0]                   coord_losses;

  pmc_sbx_coord u_coord (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (coord_enable),
      .coordinator_i   (coordinator),
      .count_i         (count),
      .lease_i         (lease_q),
      .retry_i         (retry_q),
      .board_i         (board_q),
      .floor_i         (floor_q),
      .cap_i           (cap_q),
      .time_i          (time_q),
      .boundary_i      (boundary),
      .drain_i         (drain),
      .hold_i          (hold),
      .msg_valid_i     (coord_valid),
      .msg_i           (coord_body),
      .offer_valid_o   (coord_offer),
      .offer_body_o    (coord_offer_body),
      .offer_ready_i   (offer_ready),
      .local_valid_o   (local_valid),
      .local_body_o    (local_body),
      .board_in_force_o(board_in_force),
      .sockets_o       (sockets),
      .retries_o       (retries),
      .losses_o        (coord_losses)
  );

  // socket 0 sends for its coordinator, every other socket for its member
  assign offer_valid = coordinator ? coord_offer : member_offer;
  assign offer_body  = coordinator ? coord_offer_body : member_offer_body;

  // ===========================================================================
  // Counts and events
  // ===========================================================================

  sbx_count_t grants_q;
  sbx_count_t retries_q;
  sbx_count_t dropped_q;
  sbx_count_t losses_q;
  logic       lease_event_q;
  logic       drop_event_q;
  logic [EventW-1:0] losses;

  function automatic sbx_count_t saturate(sbx_count_t count_in, logic [EventW-1:0] step);
    logic [SbxCountW:0] sum;
    sum = {1'b0, count_in} + (SbxCountW + 1)'(step);
    return sum[SbxCountW] ? '1 : sum[SbxCountW-1:0];
  endfunction

  assign losses = coord_losses + EventW'(member_loss);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q      <= '0;
      retries_q     <= '0;
      dropped_q     <= '0;
      losses_q      <= '0;
      lease_event_q <= 1'b0;
      drop_event_q  <= 1'b0;
    end else begin
      if (clear_q) begin
        grants_q  <= '0;
        retries_q <= '0;
        dropped_q <= '0;
        losses_q  <= '0;
      end else begin
        grants_q  <= saturate(grants_q, EventW'(member_grant));
        retries_q <= saturate(retries_q, retries);
        dropped_q <= saturate(dropped_q, EventW'(drop));
        losses_q  <= saturate(losses_q, losses);
      end
      lease_event_q <= losses != '0;
      drop_event_q  <= drop;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign ceiling_o = ceiling;
  assign active_o  = active;

  always_comb begin
    status_o                = '0;
    status_o.active         = active;
    status_o.coordinator    = coordinator;
    status_o.socket         = socket_i;
    status_o.count          = count;
    status_o.board_in_force = board_in_force;
    status_o.sockets        = sockets;
    status_o.ceiling        = ceiling;
    status_o.floor          = floor_applied;
    status_o.resynced       = resynced;
    status_o.lease_live     = lease_live;
    status_o.lost           = lost;
    status_o.epoch          = epoch;
    status_o.next_seq       = next_seq;
    status_o.report_no      = report_no;
    status_o.grants         = grants_q;
    status_o.retries        = retries_q;
    status_o.dropped        = dropped_q;
    status_o.lease_losses   = losses_q;
    status_o.lease_event    = lease_event_q;
    status_o.drop_event     = drop_event_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(CountInRange, count >= 3'd1 && count <= 3'd4)
  `PMC_ASSERT(IdleAlone, active || (!tx_tvalid_o && !enable_q && status_o.dropped == '0))
  `PMC_ASSERT(CeilingAboveMinimum, ceiling_o >= FloorMin)
  `PMC_ASSERT(InnerOnlyOnSocketZero, !inner_valid_q || coordinator)
  `PMC_ASSERT_SEQ(TxHeld, tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o && $stable(tx_tdata_o))

endmodule
