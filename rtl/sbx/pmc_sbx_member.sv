// =============================================================================
// pmc_sbx_member.sv : member side of the socket budget exchange
// =============================================================================

module pmc_sbx_member
  import pmc_pkg::budget_t;
  import pmc_sbx_pkg::*;
#(
    localparam int unsigned BodyW     = 56,
    localparam int unsigned GapW      = 20,
    localparam int unsigned NumNumbers = 1 << NumberW
) (
    input logic clk_i,
    input logic rst_ni,

    input socket_t                socket_i,
    input logic                   enable_i,
    input logic [PeriodExpW-1:0]  period_i,
    input sbx_time_t              time_i,
    input logic                   boundary_i,
    input budget_t                average_i,
    input budget_t                demand_i,

    // coordinator message that passed the checks
    input logic             beat_valid_i,
    input logic [BodyW-1:0] beat_i,

    // member message to send
    output logic             offer_valid_o,
    output logic [BodyW-1:0] offer_body_o,
    input  logic             offer_ready_i,

    output budget_t ceiling_o,
    output budget_t floor_o,
    output logic    resynced_o,
    output logic    lease_live_o,
    output logic    lost_o,
    output number_t epoch_o,
    output number_t next_seq_o,
    output number_t report_no_o,

    // events of this cycle
    output logic grant_o,
    output logic loss_o
);

  `include "pmc_assert.svh"

  typedef logic [GapW-1:0]       gap_t;
  typedef logic [LeaseExpW-1:0]  lease_t;

  localparam lease_t    LeaseLow  = 5'd11;
  localparam sbx_time_t TimeHalf  = sbx_time_t'(1) << (TimeW - 1);

  // ===========================================================================
  // Input stage and renewal end
  // ===========================================================================

  // The lease end that a message's echo gives is formed as the beat is taken,
  // so the cycle that applies it holds only the compares against T.
  sbx_time_t [NumNumbers-1:0] sent_time_q;
  logic      [NumNumbers-1:0] sent_valid_q;

  // Only the echo and lease of a taken beat are needed at once, and the stage
  // keeps neither its CRC nor its address, which the link has checked.
  /* verilator lint_off UNUSEDSIGNAL */
  coord_payload_t in_payload;
  beat_t          stage_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           stage_valid_q;
  sbx_time_t      stage_end_q;
  logic           stage_known_q;

  assign in_payload = coord_payload_t'(beat_i[48:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
      stage_end_q   <= '0;
      stage_known_q <= 1'b0;
    end else begin
      stage_valid_q <= beat_valid_i && enable_i;
      if (beat_valid_i) begin
        stage_q       <= beat_t'({8'h00, beat_i});
        stage_end_q   <= sent_time_q[in_payload.echo_no] + (sbx_time_t'(1) << in_payload.lease);
        stage_known_q <= sent_valid_q[in_payload.echo_no] && (in_payload.lease <= LeaseMax);
      end
    end
  end

  // ===========================================================================
  // Member state
  // ===========================================================================

  budget_t   ceiling_d,   ceiling_q;
  budget_t   floor_d,     floor_q;
  number_t   epoch_d,     epoch_q;
  logic      resynced_d,  resynced_q;
  number_t   next_seq_d,  next_seq_q;
  number_t   last_d,      last_q;
  logic      applied_d,   applied_q;
  logic      live_d,      live_q;
  sbx_time_t end_d,       end_q;
  lease_t    lease_d,     lease_q;
  logic      known_d,     known_q;
  logic      lost_d,      lost_q;
  logic      joined_d,    joined_q;
  logic      enabled_q;

  // queued messages, one of each kind
  logic      join_d,      join_q;
  logic      leave_d,     leave_q;
  logic      report_d,    report_q;
  logic      ack_d,       ack_q;
  number_t   ack_epoch_d, ack_epoch_q;
  number_t   ack_seq_d,   ack_seq_q;

  // ECHO_NO was used as the beat was taken
  /* verilator lint_off UNUSEDSIGNAL */
  coord_payload_t payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           is_resync;
  logic           is_grant;
  logic           take_resync;
  logic           ours;
  sbx_time_t      ahead;
  sbx_time_t      left;
  logic           renew;
  logic           echo_live;
  logic           live_now;
  logic           apply;
  logic           repeat_ack;
  logic           loss;
  budget_t        granted;
  budget_t        new_ceiling;
  budget_t        new_floor;
  logic           send;

  assign payload   = coord_payload_t'(stage_q.payload);
  assign is_resync = stage_valid_q && enable_i && stage_q.kind == MsgResync;
  assign is_grant  = stage_valid_q && enable_i && stage_q.kind == MsgGrant;

  // The echo of a RESYNC must name a report sent since the last reset or
  // enable, so a RESYNC left over from before them is never taken and can
  // not restart the grant numbers of an epoch already used.
  assign ahead       = stage_end_q - time_i;
  assign left        = end_q - time_i;
  assign echo_live   = stage_known_q && (ahead != '0) && (ahead <= TimeHalf);
  assign take_resync = is_resync && (payload.epoch != epoch_q || !resynced_q) && echo_live;

  // renewal, later end only, except that a new epoch sets the end afresh
  assign ours  = stage_valid_q && enable_i && (resynced_q || take_resync) &&
                 (take_resync || payload.epoch == epoch_q);
  assign renew = ours && echo_live && (take_resync || !live_q || ahead > left);
  assign live_now = live_q || renew;

  // grant in order, of this epoch, under a live lease
  assign apply = is_grant && resynced_q && payload.epoch == epoch_q &&
                 payload.seq == next_seq_q && live_now;
  assign repeat_ack = is_grant && !apply && applied_q && payload.epoch == epoch_q &&
                      payload.seq == last_q;

  // The first grant of an epoch only lowers C_in. F_app is kept at or below
  // the new C_in, so a later lease loss never raises the ceiling.
  assign granted     = (payload.seq == '0 && ceiling_q < payload.grant) ? ceiling_q : payload.grant;
  assign new_ceiling = (granted < FloorMin) ? FloorMin : granted;
  always_comb begin
    if (payload.floor > new_ceiling) begin
      new_floor = new_ceiling;
    end else if (payload.floor < FloorMin) begin
      new_floor = FloorMin;
    end else begin
      new_floor = payload.floor;
    end
  end

  // a renewed lease always ends after T
  assign loss = enable_i && live_q && !renew && (time_i == end_q);

  always_comb begin
    ceiling_d   = ceiling_q;
    floor_d     = floor_q;
    epoch_d     = epoch_q;
    resynced_d  = resynced_q;
    next_seq_d  = next_seq_q;
    last_d      = last_q;
    applied_d   = applied_q;
    live_d      = live_q;
    end_d       = end_q;
    lease_d     = lease_q;
    known_d     = known_q;
    lost_d      = lost_q;
    joined_d    = joined_q;
    join_d      = join_q;
    leave_d     = leave_q;
    report_d    = report_q;
    ack_d       = ack_q;
    ack_epoch_d = ack_epoch_q;
    ack_seq_d   = ack_seq_q;

    // sent message leaves the queue
    if (send) begin
      if (leave_q) begin
        leave_d = 1'b0;
      end else if (ack_q) begin
        ack_d = 1'b0;
      end else if (join_q) begin
        join_d = 1'b0;
      end else begin
        report_d = 1'b0;
      end
    end

    if (!enable_i) begin
      // disable
      if (enabled_q) begin
        ceiling_d  = floor_q;
        resynced_d = 1'b0;
        live_d     = 1'b0;
        leave_d    = joined_q;
        joined_d   = 1'b0;
      end
      join_d   = 1'b0;
      report_d = 1'b0;
      ack_d    = 1'b0;
    end else begin
      // coordinator message
      if (take_resync) begin
        epoch_d    = payload.epoch;
        resynced_d = 1'b1;
        next_seq_d = '0;
        applied_d  = 1'b0;
        join_d     = 1'b0;
      end
      if (ours) begin
        lease_d = payload.lease;
        known_d = 1'b1;
      end
      if (renew) begin
        live_d = 1'b1;
        end_d  = stage_end_q;
      end
      if (apply) begin
        ceiling_d  = new_ceiling;
        floor_d    = new_floor;
        lost_d     = 1'b0;
        last_d     = payload.seq;
        applied_d  = 1'b1;
        next_seq_d = payload.seq + 1'b1;
      end
      if (apply || repeat_ack) begin
        ack_d       = 1'b1;
        ack_epoch_d = payload.epoch;
        ack_seq_d   = payload.seq;
      end

      // lease loss
      if (loss) begin
        live_d    = 1'b0;
        ceiling_d = apply ? new_floor : floor_q;
        lost_d    = 1'b1;
      end

      // join and report
      if (!enabled_q) begin
        join_d   = 1'b1;
        joined_d = 1'b1;
      end else if (boundary_i) begin
        if (resynced_d) begin
          report_d = 1'b1;
        end else begin
          join_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ceiling_q   <= FloorMin;
      floor_q     <= FloorMin;
      epoch_q     <= '0;
      resynced_q  <= 1'b0;
      next_seq_q  <= '0;
      last_q      <= '0;
      applied_q   <= 1'b0;
      live_q      <= 1'b0;
      end_q       <= '0;
      lease_q     <= LeaseReset;
      known_q     <= 1'b0;
      lost_q      <= 1'b0;
      joined_q    <= 1'b0;
      enabled_q   <= 1'b0;
      join_q      <= 1'b0;
      leave_q     <= 1'b0;
      report_q    <= 1'b0;
      ack_q       <= 1'b0;
      ack_epoch_q <= '0;
      ack_seq_q   <= '0;
    end else begin
      ceiling_q   <= ceiling_d;
      floor_q     <= floor_d;
      epoch_q     <= epoch_d;
      resynced_q  <= resynced_d;
      next_seq_q  <= next_seq_d;
      last_q      <= last_d;
      applied_q   <= applied_d;
      live_q      <= live_d;
      end_q       <= end_d;
      lease_q     <= lease_d;
      known_q     <= known_d;
      lost_q      <= lost_d;
      joined_q    <= joined_d;
      enabled_q   <= enable_i;
      join_q      <= join_d;
      leave_q     <= leave_d;
      report_q    <= report_d;
      ack_q       <= ack_d;
      ack_epoch_q <= ack_epoch_d;
      ack_seq_q   <= ack_seq_d;
    end
  end

  // ===========================================================================
  // Spacing and message formation
  // ===========================================================================

  // Messages leave at least 2^(LEASE-4) cycles apart, with LEASE the lease
  // length in force, or the period before the first coordinator message.
  gap_t            gap_d, gap_q;
  lease_t          spacing_lease;
  logic [4:0]      spacing;
  logic            spaced;
  number_t         report_no_q;
  member_payload_t out_payload;
  msg_type_e       out_kind;

  always_comb begin
    if (!known_q) begin
      spacing_lease = period_i;
    end else if (lease_q < LeaseLow) begin
      spacing_lease = LeaseLow;
    end else if (lease_q > LeaseMax) begin
      spacing_lease = LeaseMax;
    end else begin
      spacing_lease = lease_q;
    end
  end

  assign spacing = spacing_lease - 5'd4;
  assign spaced  = (gap_q >> spacing) != '0;

  always_comb begin
    if (leave_q) begin
      out_kind = MsgLeave;
    end else if (ack_q) begin
      out_kind = MsgAck;
    end else if (join_q) begin
      out_kind = MsgJoin;
    end else begin
      out_kind = MsgReport;
    end
  end

  always_comb begin
    out_payload.report_no = report_no_q;
    out_payload.average   = average_i;
    out_payload.demand    = demand_i;
    out_payload.epoch     = ack_q && !leave_q ? ack_epoch_q : epoch_q;
    out_payload.seq       = ack_q && !leave_q ? ack_seq_q : (applied_q ? last_q : '0);
    out_payload.lost      = lost_q;
    out_payload.zero      = '0;
  end

  assign offer_valid_o = spaced && (leave_q || ack_q || join_q || report_q);
  assign offer_body_o  = {out_kind, socket_i, socket_t'(0), out_payload};
  assign send          = offer_valid_o && offer_ready_i;

  assign gap_d = send ? '0 : (gap_q == '1 ? gap_q : gap_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q        <= '1;
      report_no_q  <= '0;
      sent_time_q  <= '0;
      sent_valid_q <= '0;
    end else begin
      gap_q <= gap_d;
      if (send) begin
        report_no_q              <= report_no_q + 1'b1;
        sent_time_q[report_no_q] <= time_i;
      end

      // an enable forgets every earlier report, and one sent in that cycle
      if (enable_i && !enabled_q) begin
        sent_valid_q <= '0;
      end else if (send) begin
        sent_valid_q[report_no_q] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign ceiling_o    = ceiling_q;
  assign floor_o      = floor_q;
  assign resynced_o   = resynced_q;
  assign lease_live_o = live_q;
  assign lost_o       = lost_q;
  assign epoch_o      = epoch_q;
  assign next_seq_o   = next_seq_q;
  assign report_no_o  = report_no_q;
  assign grant_o      = apply;
  assign loss_o       = loss;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT(CeilingAboveMinimum, ceiling_q >= FloorMin)
  `PMC_ASSERT(CeilingAboveFloor, ceiling_q >= floor_q)
  `PMC_ASSERT(FloorAboveMinimum, floor_q >= FloorMin)
  `PMC_ASSERT(AppliedInEpoch, !apply || (resynced_q && payload.epoch == epoch_q))
  `PMC_ASSERT(AppliedInOrder, !apply || payload.seq == next_seq_q)
  `PMC_ASSERT(AppliedOnce, !(apply && applied_q && payload.seq == last_q))
  `PMC_ASSERT(AppliedUnderLease, !apply || live_now)
  `PMC_ASSERT(FirstGrantLowers, !(apply && payload.seq == '0) || new_ceiling <= ceiling_q)
  `PMC_ASSERT(HeldWhileDisabled, enable_i || !enabled_q || ceiling_d == floor_q)
  `PMC_ASSERT(NoLeaseWhileDisabled, enabled_q || !live_q)
  `PMC_ASSERT(OnlyLeaveWhileDisabled, enabled_q || !(join_q || report_q || ack_q))
  `PMC_ASSERT_SEQ(AckFollowsApply, apply |=> ack_q)

endmodule
