// =============================================================================
// pmc_sbx_coord.sv : coordinator of the socket budget exchange
// =============================================================================

module pmc_sbx_coord
  import pmc_pkg::budget_t;
  import pmc_sbx_pkg::*;
#(
    localparam int unsigned BodyW   = 56,
    localparam int unsigned BitW    = 5,
    localparam int unsigned RemainW = BoardW + 2,
    localparam int unsigned EventW  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  enable_i,
    input logic                  coordinator_i,
    input socket_count_t         count_i,
    input logic [LeaseExpW-1:0]  lease_i,
    input logic [RetryW-1:0]     retry_i,
    input board_t                board_i,
    input budget_t [NumSockets-1:0] floor_i,
    input budget_t [NumSockets-1:0] cap_i,
    input sbx_time_t             time_i,
    input logic                  boundary_i,
    input logic                  drain_i,
    input logic                  hold_i,

    // member message that passed the checks, from the input or the own member
    input logic             msg_valid_i,
    input logic [BodyW-1:0] msg_i,

    // messages to members 1 to 3
    output logic             offer_valid_o,
    output logic [BodyW-1:0] offer_body_o,
    input  logic             offer_ready_i,

    // messages to the own member, taken in the cycle they are offered
    output logic             local_valid_o,
    output logic [BodyW-1:0] local_body_o,

    output board_t                             board_in_force_o,
    output sbx_socket_status_t [NumSockets-1:0] sockets_o,

    // counts of this cycle
    output logic [EventW-1:0] retries_o,
    output logic [EventW-1:0] losses_o
);

  `include "pmc_assert.svh"

  typedef logic [LeaseExpW-1:0]      lease_t;
  typedef logic [RetryW-1:0]         timer_t;
  typedef logic [BitW-1:0]           bit_t;
  typedef logic signed [RemainW-1:0] remain_t;

  typedef struct packed {
    sbx_state_e state;
    number_t    epoch;
    number_t    seq;
    budget_t    acked;
    budget_t    acked_floor;
    logic       acked_valid;
    logic       out_valid;
    budget_t    out_grant;
    number_t    out_seq;
    budget_t    out_floor;
    budget_t    demand;
    budget_t    average;
    number_t    report_no;
    sbx_time_t  received;
    lease_t     lease_max;
    budget_t    floor_bound;
    budget_t    counted;
    logic       resync_pending;
    logic       resend;
  } entry_t;

  typedef entry_t [NumSockets-1:0] table_t;

  localparam bit_t LevelTop = bit_t'(BoardW - 1);

  // ===========================================================================
  // Table rules
  // ===========================================================================

  // Each rule reads a few fields of a whole entry.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic budget_t higher(budget_t left, budget_t right);
    return (left > right) ? left : right;
  endfunction

  function automatic budget_t bound_of(entry_t entry);
    return higher(entry.acked_floor, entry.out_valid ? entry.out_floor : '0);
  endfunction

  function automatic budget_t counted_of(entry_t entry);
    budget_t value;
    unique case (entry.state)
      SbxActive: begin
        value = higher(higher(entry.acked, entry.out_valid ? entry.out_grant : '0), entry.average);
      end
      SbxExpired: value = entry.acked_valid ? entry.floor_bound : CountMax;
      default:    value = CountMax;
    endcase
    return value;
  endfunction

  // floor bound taken before the outstanding grant is dropped
  function automatic entry_t expire(entry_t entry);
    entry_t result;
    result                = entry;
    result.floor_bound    = bound_of(entry);
    result.state          = SbxExpired;
    result.out_valid      = 1'b0;
    result.resync_pending = 1'b0;
    return result;
  endfunction

  function automatic budget_t clamp(logic [BoardW-1:0] level, budget_t low, budget_t high);
    budget_t value;
    if (level <= BoardW'(low)) begin
      value = low;
    end else if (level >= BoardW'(high)) begin
      value = high;
    end else begin
      value = budget_t'(level);
    end
    return value;
  endfunction

  function automatic logic [BodyW-1:0] form(msg_type_e kind, socket_t member, entry_t entry,
                                            lease_t lease);
    coord_payload_t payload;
    logic           grant;
    grant           = kind == MsgGrant;
    payload.echo_no = entry.report_no;
    payload.epoch   = entry.epoch;
    payload.seq     = grant ? entry.out_seq : '0;
    payload.grant   = grant ? entry.out_grant : '0;
    payload.floor   = grant ? entry.out_floor : '0;
    payload.lease   = lease;
    return {kind, socket_t'(0), member, payload};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // State
  // ===========================================================================

  table_t                        table_d,  table_q;
  logic   [BoardW-1:0]           sk_d,     sk_q;
  board_t                        p_in_d,   p_in_q;
  logic                          enabled_q;
  logic                          init;
  logic   [NumSockets-1:0]       member_of;
  logic   [NumSockets-1:0]       waiting;
  logic                          hold_raise;

  assign init = enable_i && !enabled_q;

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      member_of[s] = SocketCountW'(s) < count_i;
      waiting[s]   = member_of[s] && table_q[s].state inside {SbxAbsent, SbxSyncing};
    end
  end

  // no raise while a member may still hold a grant from before the reset
  assign hold_raise = hold_i && (waiting != '0);

  // ===========================================================================
  // Message update, cycles m and m+1
  // ===========================================================================

  // The stage keeps neither the CRC nor the address of a checked beat, and
  // the zero bits of the payload have no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t           stage_q;
  member_payload_t message;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            stage_valid_q;
  socket_t         source;
  logic            update;
  entry_t          updated;
  logic            new_epoch;
  logic            lost_expire;
  number_t         epoch_base;
  number_t         epoch_distance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= msg_valid_i && enable_i;
      if (msg_valid_i) begin
        stage_q <= beat_t'({8'h00, msg_i});
      end
    end
  end

  assign message = member_payload_t'(stage_q.payload);
  assign source  = stage_q.src;

  // messages that arrive while the link drains after reset are ignored
  assign update = stage_valid_q && enable_i && !init && !drain_i;

  always_comb begin
    updated           = table_q[source];
    updated.demand    = message.demand;
    updated.average   = message.average;
    updated.report_no = message.report_no;
    updated.received  = time_i;

    // A member that reports a lost lease is at its floor, so it is expired
    // before the message acts. Only an ACTIVE member is expired, because in
    // SYNCING the flag stays set until the first grant is applied and an
    // expiry there would restart the epoch on every report.
    // Only a REPORT counts, because an ACK with LOST can arrive after the
    // member has applied a later grant.
    lost_expire = message.lost && updated.state == SbxActive && stage_q.kind == MsgReport;
    if (lost_expire) begin
      updated = expire(updated);
    end

    new_epoch = 1'b0;
    unique case (stage_q.kind)
      MsgJoin:   new_epoch = !(updated.state == SbxSyncing && updated.resync_pending);
      MsgReport: new_epoch = updated.state inside {SbxAbsent, SbxExpired};
      MsgAck: begin
        if (updated.out_valid && message.epoch == updated.epoch &&
            message.seq == updated.out_seq) begin
          updated.acked       = updated.out_grant;
          updated.acked_floor = updated.out_floor;
          updated.acked_valid = 1'b1;
          updated.out_valid   = 1'b0;
          updated.state       = SbxActive;
          updated.resend      = updated.out_seq == '0;
        end
      end
      MsgLeave: begin
        if (updated.state != SbxAbsent) begin
          updated = expire(updated);
        end
      end
      default: ;
    endcase

    // the later of the two epochs in wrapping order, so the new one differs from both
    epoch_distance = message.epoch - updated.epoch;
    epoch_base     = !epoch_distance[NumberW-1] ? message.epoch : updated.epoch;
    if (new_epoch) begin
      updated.epoch          = epoch_base + 1'b1;
      updated.seq            = '0;
      updated.state          = SbxSyncing;
      updated.acked_valid    = 1'b0;
      updated.out_valid      = 1'b0;
      updated.lease_max      = lease_i;
      updated.resync_pending = 1'b1;
      updated.resend         = 1'b0;
    end

    // the member has taken the RESYNC
    if (updated.state == SbxSyncing && updated.resync_pending && message.epoch == updated.epoch &&
        stage_q.kind != MsgJoin) begin
      updated.resync_pending = 1'b0;
    end

    updated.counted = counted_of(updated);
  end

  // ===========================================================================
  // Water-fill
  // ===========================================================================

  // With U = max(F, min(C, D)) taken at the boundary, the filled value of a
  // member is min(C, max(F, min(D, L))) = clamp(L, F, U), which needs two
  // compares per cycle. The remainder P - S counts down and its sign decides.
  budget_t [NumSockets-1:0] snap_floor_q;
  budget_t [NumSockets-1:0] snap_upper_q;
  board_t                   snap_board_q;
  logic                     fill_active_q;
  logic                     fill_done_q;
  bit_t                     fill_bit_q;
  socket_t                  fill_member_q;
  logic    [BoardW-1:0]     level_q;
  remain_t                  remain_q;
  budget_t [NumSockets-1:0] target_q;
  logic    [BoardW-1:0]     trial;
  budget_t                  filled;
  remain_t                  remain_next;
  logic                     fill_last;
  logic                     fill_start;

  assign fill_start  = enable_i && boundary_i;
  assign trial       = level_q | (BoardW'(1) << fill_bit_q);
  assign filled      = clamp(trial, snap_floor_q[fill_member_q], snap_upper_q[fill_member_q]);
  assign remain_next = remain_q - RemainW'(filled);
  assign fill_last   = SocketCountW'(fill_member_q) == count_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_floor_q  <= '0;
      snap_upper_q  <= '0;
      snap_board_q  <= '0;
      fill_active_q <= 1'b0;
      fill_done_q   <= 1'b0;
      fill_bit_q    <= '0;
      fill_member_q <= '0;
      level_q       <= '0;
      remain_q      <= '0;
      target_q      <= '0;
    end else if (!enable_i) begin
      fill_active_q <= 1'b0;
      fill_done_q   <= 1'b0;
    end else if (fill_start) begin
      for (int s = 0; s < NumSockets; s++) begin
        snap_floor_q[s] <= floor_i[s];
        snap_upper_q[s] <= higher(floor_i[s], (cap_i[s] < table_q[s].demand) ? cap_i[s]
                                                                             : table_q[s].demand);
      end
      snap_board_q  <= board_i;
      fill_active_q <= 1'b1;
      fill_done_q   <= 1'b0;
      fill_bit_q    <= LevelTop;
      fill_member_q <= '0;
      level_q       <= '0;
      remain_q      <= RemainW'(board_i);
    end else if (fill_active_q) begin
      if (fill_last) begin
        if (!remain_next[RemainW-1]) begin
          level_q <= trial;
        end
        remain_q      <= RemainW'(snap_board_q);
        fill_member_q <= '0;
        fill_bit_q    <= fill_bit_q - 1'b1;
        if (fill_bit_q == '0) begin
          fill_active_q <= 1'b0;
          fill_done_q   <= 1'b1;
        end
      end else begin
        remain_q      <= remain_next;
        fill_member_q <= fill_member_q + 1'b1;
      end
    end else if (fill_done_q) begin
      fill_done_q <= 1'b0;
      for (int s = 0; s < NumSockets; s++) begin
        target_q[s] <= clamp(level_q, snap_floor_q[s], snap_upper_q[s]);
      end
    end
  end

  // ===========================================================================
  // Grant visits, cycles w and w+1
  // ===========================================================================

  logic    visit_active_q;
  socket_t visit_q;
  logic    visit_go;
  entry_t  visited;
  entry_t  granted;
  budget_t target;
  logic    eligible;
  logic    lower;
  remain_t room;
  logic    grant_issue;
  logic    raise;
  logic    visit_last;
  logic    first_grant;
  budget_t raised_k;
  logic    queue_valid_q;
  logic    queue_grant_q;
  socket_t queue_member_q;

  // A visit waits while any member message is in m+1. A message of the
  // same member would be overwritten, and one of another member can raise
  // that member's K in the cycle the raise is checked against SK.
  assign visit_go   = visit_active_q && enable_i && !stage_valid_q;
  assign visited    = table_q[visit_q];
  assign target     = target_q[visit_q];
  assign visit_last = SocketCountW'(visit_q) == count_i - 1'b1;

  assign eligible = visited.state inside {SbxSyncing, SbxActive} && !visited.out_valid &&
                    (!visited.acked_valid || target != visited.acked || visited.resend);
  // A grant above A raises the member's ceiling, even where K is held above
  // it by the reported average, so it is checked with K at max(K, W).
  assign lower    = first_grant || target <= visited.acked;
  assign raised_k = (target > visited.counted) ? target : visited.counted;
  assign room     = RemainW'(p_in_q) - RemainW'(sk_q) + RemainW'(visited.counted) -
                    RemainW'(raised_k);

  assign grant_issue = visit_go && eligible && (lower || (!hold_raise && !room[RemainW-1]));
  assign raise       = grant_issue && !lower;

  // A member counted at K_max may run at any ceiling up to it, so its first
  // grant carries F_min, which it applies exactly and which no check needs.
  assign first_grant = visited.state == SbxSyncing;

  always_comb begin
    granted           = visited;
    granted.out_valid = 1'b1;
    granted.out_grant = first_grant ? FloorMin : target;
    granted.out_seq   = visited.seq;
    granted.out_floor = first_grant ? FloorMin : floor_i[visit_q];
    granted.seq       = visited.seq + 1'b1;
    granted.resend    = 1'b0;
    granted.counted   = lower ? visited.counted : raised_k;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_active_q <= 1'b0;
      visit_q        <= '0;
      queue_valid_q  <= 1'b0;
      queue_grant_q  <= 1'b0;
      queue_member_q <= '0;
    end else begin
      queue_valid_q  <= visit_go && (grant_issue || visited.state != SbxAbsent);
      queue_grant_q  <= grant_issue;
      queue_member_q <= visit_q;
      if (!enable_i) begin
        visit_active_q <= 1'b0;
      end else if (fill_done_q) begin
        visit_active_q <= 1'b1;
        visit_q        <= '0;
      end else if (visit_go) begin
        visit_active_q <= !visit_last;
        visit_q        <= visit_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Lease timers
  // ===========================================================================

  // The compare against 2^LM + A is registered, and a result is dropped when
  // the entry's receipt time or LM changes in the same cycle. An expiry one
  // cycle late only keeps the member counted higher.
  logic [NumSockets-1:0] run_out_d, run_out_q;
  logic [NumSockets-1:0] dequeued;
  logic [NumSockets-1:0] expiring;

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      sbx_time_t elapsed;
      logic [TimeW:0] limit;
      elapsed      = time_i - table_q[s].received;
      limit        = ((TimeW + 1)'(1) << table_q[s].lease_max) + (TimeW + 1)'(ApplyTime);
      run_out_d[s] = ({1'b0, elapsed} >= limit) && !(update && source == socket_t'(s)) &&
                     !dequeued[s] && !init;
      expiring[s]  = enable_i && !init && run_out_q[s] && member_of[s] &&
                     table_q[s].state inside {SbxActive, SbxSyncing} &&
                     !(update && source == socket_t'(s)) &&
                     !(grant_issue && visit_q == socket_t'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_out_q <= '0;
    end else begin
      run_out_q <= run_out_d;
    end
  end

  // ===========================================================================
  // Retransmit timers and output queue
  // ===========================================================================

  timer_t [NumSockets-1:0] grant_timer_d,  grant_timer_q;
  timer_t [NumSockets-1:0] resync_timer_d, resync_timer_q;
  logic   [NumSockets-1:0] pend_resync_d,  pend_resync_q;
  logic   [NumSockets-1:0] pend_grant_d,   pend_grant_q;
  logic   [NumSockets-1:0] pend_echo_d,    pend_echo_q;
  logic   [NumSockets-1:0] grant_fire;
  logic   [NumSockets-1:0] resync_fire;
  logic   [NumSockets-1:0] started;
  table_t                  next_table;

  // one write per member and cycle, message update first
  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      next_table[s] = table_q[s];
      started[s]    = 1'b0;
      if (update && source == socket_t'(s)) begin
        next_table[s] = updated;
        started[s]    = new_epoch;
      end else if (grant_issue && visit_q == socket_t'(s)) begin
        next_table[s] = granted;
      end else if (expiring[s]) begin
        next_table[s]         = expire(table_q[s]);
        next_table[s].counted = counted_of(next_table[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      grant_fire[s]  = 1'b0;
      resync_fire[s] = 1'b0;

      // grant retransmit from w+1
      grant_timer_d[s] = grant_timer_q[s];
      if (grant_issue && visit_q == socket_t'(s)) begin
        grant_timer_d[s] = retry_i;
      end else if (enable_i && next_table[s].out_valid) begin
        if (grant_timer_q[s] == '0) begin
          grant_fire[s]    = 1'b1;
          grant_timer_d[s] = retry_i - 1'b1;
        end else begin
          grant_timer_d[s] = grant_timer_q[s] - 1'b1;
        end
      end

      // RESYNC retransmit until the member answers in the new epoch
      resync_timer_d[s] = resync_timer_q[s];
      if (started[s]) begin
        resync_timer_d[s] = retry_i - 1'b1;
      end else if (enable_i && next_table[s].state == SbxSyncing &&
                   next_table[s].resync_pending) begin
        if (resync_timer_q[s] == '0) begin
          resync_fire[s]    = 1'b1;
          resync_timer_d[s] = retry_i - 1'b1;
        end else begin
          resync_timer_d[s] = resync_timer_q[s] - 1'b1;
        end
      end
    end
  end

  // Queued messages are formed from the table when they leave, so a newer
  // message of a kind replaces an older one and a grant carries the newest
  // ECHO_NO. A grant whose O is gone is dropped from the queue.
  msg_type_e local_kind;
  msg_type_e offer_kind;
  socket_t   offer_member;
  logic      local_send;
  logic      offer_send;

  assign local_valid_o = enable_i && (pend_resync_q[0] || pend_grant_q[0] || pend_echo_q[0]);
  assign local_kind    = pend_resync_q[0] ? MsgResync : (pend_grant_q[0] ? MsgGrant : MsgEcho);
  assign local_body_o  = form(local_kind, socket_t'(0), table_q[0], lease_i);
  assign local_send    = local_valid_o;

  always_comb begin
    offer_valid_o = 1'b0;
    offer_member  = '0;
    offer_kind    = MsgEcho;
    for (int s = NumSockets - 1; s >= 1; s--) begin
      if (pend_resync_q[s] || pend_grant_q[s] || pend_echo_q[s]) begin
        offer_valid_o = enable_i;
        offer_member  = socket_t'(s);
        offer_kind    = pend_resync_q[s] ? MsgResync : (pend_grant_q[s] ? MsgGrant : MsgEcho);
      end
    end
  end

  assign offer_body_o = form(offer_kind, offer_member, table_q[offer_member], lease_i);
  assign offer_send   = offer_valid_o && offer_ready_i;

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      logic      sent;
      msg_type_e kind;
      logic      queued;
      sent   = (s == 0) ? local_send : (offer_send && offer_member == socket_t'(s));
      kind   = (s == 0) ? local_kind : offer_kind;
      queued = queue_valid_q && queue_member_q == socket_t'(s);
      dequeued[s] = sent;

      pend_resync_d[s] = (pend_resync_q[s] && !(sent && kind == MsgResync)) || started[s] ||
                         resync_fire[s];
      pend_grant_d[s]  = ((pend_grant_q[s] && !(sent && kind == MsgGrant)) ||
                          (queued && queue_grant_q) || grant_fire[s]) && next_table[s].out_valid;
      pend_echo_d[s]   = ((pend_echo_q[s] && !(sent && kind == MsgEcho)) ||
                          (queued && !queue_grant_q)) && !started[s];
      if (!enable_i || init) begin
        pend_resync_d[s] = 1'b0;
        pend_grant_d[s]  = 1'b0;
        pend_echo_d[s]   = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Table write and counted sum
  // ===========================================================================

  always_comb begin
    table_d = next_table;
    for (int s = 0; s < NumSockets; s++) begin
      // LM covers every LEASE that leaves in this epoch
      if (dequeued[s] && !started[s] && lease_i > next_table[s].lease_max) begin
        table_d[s].lease_max = lease_i;
      end
      if (init) begin
        table_d[s].state          = SbxAbsent;
        table_d[s].acked_valid    = 1'b0;
        table_d[s].out_valid      = 1'b0;
        table_d[s].resync_pending = 1'b0;
        table_d[s].resend         = 1'b0;
        table_d[s].counted        = member_of[s] ? CountMax : '0;
      end
    end
  end

  always_comb begin
    sk_d = '0;
    for (int s = 0; s < NumSockets; s++) begin
      sk_d = sk_d + BoardW'(table_d[s].counted);
    end
  end

  // A lower board value waits until the counted sum is within it, and never
  // lands in the cycle of a raise that was checked against the old value or
  // of a message update that can raise a K.
  always_comb begin
    p_in_d = p_in_q;
    if (!coordinator_i || board_i > p_in_q) begin
      p_in_d = board_i;
    end else if (board_i < p_in_q && sk_q <= board_i && !raise && !update) begin
      p_in_d = board_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSockets; s++) begin
        table_q[s]         <= '0;
        table_q[s].state   <= SbxAbsent;
        table_q[s].counted <= CountMax;
      end
      sk_q           <= BoardW'(NumSockets) * BoardW'(CountMax);
      p_in_q         <= BoardReset;
      enabled_q      <= 1'b0;
      grant_timer_q  <= '0;
      resync_timer_q <= '0;
      pend_resync_q  <= '0;
      pend_grant_q   <= '0;
      pend_echo_q    <= '0;
    end else begin
      table_q        <= table_d;
      sk_q           <= sk_d;
      p_in_q         <= p_in_d;
      enabled_q      <= enable_i;
      grant_timer_q  <= grant_timer_d;
      resync_timer_q <= resync_timer_d;
      pend_resync_q  <= pend_resync_d;
      pend_grant_q   <= pend_grant_d;
      pend_echo_q    <= pend_echo_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    retries_o = '0;
    losses_o  = EventW'(update && lost_expire);
    for (int s = 0; s < NumSockets; s++) begin
      retries_o = retries_o + EventW'(grant_fire[s]);
      losses_o  = losses_o + EventW'(expiring[s]);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      sockets_o[s].state             = table_q[s].state;
      sockets_o[s].epoch             = table_q[s].epoch;
      sockets_o[s].seq               = table_q[s].seq;
      sockets_o[s].acked             = table_q[s].acked;
      sockets_o[s].outstanding       = table_q[s].out_valid;
      sockets_o[s].outstanding_grant = table_q[s].out_grant;
      sockets_o[s].counted           = table_q[s].counted;
      sockets_o[s].demand            = table_q[s].demand;
      sockets_o[s].average           = table_q[s].average;
    end
  end

  assign board_in_force_o = p_in_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [BoardW-1:0] sk_check;
  logic              counted_ok;
  logic              queue_ok;

  always_comb begin
    sk_check   = '0;
    counted_ok = 1'b1;
    queue_ok   = 1'b1;
    for (int s = 0; s < NumSockets; s++) begin
      sk_check = sk_check + BoardW'(table_q[s].counted);
      if (enabled_q && member_of[s] && table_q[s].counted != counted_of(table_q[s])) begin
        counted_ok = 1'b0;
      end
      if (pend_grant_q[s] && !table_q[s].out_valid) begin
        queue_ok = 1'b0;
      end
    end
  end

  `PMC_ASSERT(SumOfCounted, sk_q == sk_check)
  `PMC_ASSERT(CountedFollowsState, counted_ok)
  `PMC_ASSERT(QueuedGrantOutstanding, queue_ok)
  `PMC_ASSERT(OneOutstandingGrant, !grant_issue || !visited.out_valid)
  `PMC_ASSERT(RaiseWithinBoard, !raise || (int'(sk_q) - int'(visited.counted) + int'(raised_k) <=
                                           int'(p_in_q)))
  `PMC_ASSERT(RaiseAfterHold, !raise || !hold_raise)
  `PMC_ASSERT(VisitAfterMessage, !visit_go || !stage_valid_q)
  `PMC_ASSERT(RaiseSumWithinBoard, !raise || sk_d <= p_in_q)
  `PMC_ASSERT(GrantWithinCap, !grant_issue || target <= higher(snap_upper_q[visit_q],
                                                                snap_floor_q[visit_q]))
  `PMC_ASSERT(LeaseLengthKnown, !(enabled_q && table_q[0].state inside {SbxActive, SbxSyncing}) ||
                                table_q[0].lease_max != '0)

endmodule
