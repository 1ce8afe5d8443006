// =============================================================================
// sbx_proof.sv : exchange proof for two sockets on a lossy channel
// =============================================================================

module sbx_proof
  import pmc_pkg::budget_t;
  import pmc_sbx_pkg::*;
#(
    parameter  int unsigned           Hold      = 64,
    parameter  int unsigned           LinkDelay = 16,
    parameter  logic [PeriodExpW-1:0] Period    = 5'd6,
    parameter  logic [LeaseExpW-1:0]  Lease     = 5'd5,
    parameter  logic [RetryW-1:0]     Retry     = 16'd40,
    localparam int unsigned           Sockets   = 2,
    localparam int unsigned           Slots     = 2,
    localparam int unsigned           BeatW     = 64,
    localparam int unsigned           WaitW     = 8
) (
    input logic clk_i,

    input logic     [Sockets-1:0] rst_ni,
    input sbx_cfg_t [Sockets-1:0] cfg_i,
    input budget_t  [Sockets-1:0] average_i,
    input budget_t  [Sockets-1:0] demand_i,

    // channel choices per direction, 0 from socket 0 and 1 from socket 1
    input logic [Sockets-1:0]      accept_i,
    input logic [Sockets-1:0][1:0] action_i
);

  typedef logic [BeatW-1:0] beat_bits_t;
  typedef logic [WaitW-1:0] wait_t;

  localparam logic [1:0] Keep    = 2'd0;
  localparam logic [1:0] Drop    = 2'd1;
  localparam logic [1:0] Deliver = 2'd2;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // ===========================================================================
  // Sockets
  // ===========================================================================

  logic        [Sockets-1:0] tx_valid;
  logic        [Sockets-1:0] tx_ready;
  beat_bits_t  [Sockets-1:0] tx_data;
  logic        [Sockets-1:0] rx_valid;
  logic        [Sockets-1:0] rx_ready;
  beat_bits_t  [Sockets-1:0] rx_data;
  budget_t     [Sockets-1:0] ceiling;
  logic        [Sockets-1:0] active;
  sbx_status_t [Sockets-1:0] status;

  pmc_sbx #(
      .Hold(Hold)
  ) u_coordinator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni[0]),
      .socket_i   (socket_t'(0)),
      .count_i    (socket_count_t'(2)),
      .cfg_i      (cfg_i[0]),
      .tx_tvalid_o(tx_valid[0]),
      .tx_tready_i(tx_ready[0]),
      .tx_tdata_o (tx_data[0]),
      .rx_tvalid_i(rx_valid[0]),
      .rx_tready_o(rx_ready[0]),
      .rx_tdata_i (rx_data[0]),
      .average_i  (average_i[0]),
      .demand_i   (demand_i[0]),
      .ceiling_o  (ceiling[0]),
      .active_o   (active[0]),
      .status_o   (status[0])
  );

  pmc_sbx #(
      .Hold(Hold)
  ) u_member (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni[1]),
      .socket_i   (socket_t'(1)),
      .count_i    (socket_count_t'(2)),
      .cfg_i      (cfg_i[1]),
      .tx_tvalid_o(tx_valid[1]),
      .tx_tready_i(tx_ready[1]),
      .tx_tdata_o (tx_data[1]),
      .rx_tvalid_i(rx_valid[1]),
      .rx_tready_o(rx_ready[1]),
      .rx_tdata_i (rx_data[1]),
      .average_i  (average_i[1]),
      .demand_i   (demand_i[1]),
      .ceiling_o  (ceiling[1]),
      .active_o   (active[1]),
      .status_o   (status[1])
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Both sockets start in reset. Either may be reset again at any later cycle.
  always_comb begin
    if (first_q) begin
      assume (rst_ni == '0);
    end
  end

  // ===========================================================================
  // Cycle count and reset age
  // ===========================================================================

  // The .sby cuts each unit's T and reset age and this block drives them. Both
  // start from one free value N, which is the state that a reset followed by
  // N cycles with ENABLE clear reaches, because nothing else moves while the
  // exchange is off. A later reset starts them from zero as the unit does.
  sbx_time_t [Sockets-1:0] time_q;
  sbx_time_t [Sockets-1:0] age_q;
  sbx_time_t [Sockets-1:0] time_now;
  sbx_time_t [Sockets-1:0] age_now;

  always_comb begin
    for (int s = 0; s < Sockets; s++) begin
      time_now[s] = rst_ni[s] ? time_q[s] : '0;
      age_now[s]  = rst_ni[s] ? age_q[s] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Sockets; s++) begin
      if (first_q) begin
        age_q[s] <= time_q[s];
      end else if (!rst_ni[s]) begin
        time_q[s] <= '0;
        age_q[s]  <= '0;
      end else begin
        time_q[s] <= time_q[s] + 1'b1;
        if (age_q[s] != '1) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
      end
    end
  end

  // The receive CRC compares are cut in the .sby. The channel carries only
  // beats as their sender formed them, so every compare passes.
  always_comb begin
    assume (u_coordinator.u_link.crc_ok);
    assume (u_member.u_link.crc_ok);
  end

  always_comb begin
    assume (u_coordinator.time_q == time_now[0]);
    assume (u_coordinator.age_q == age_now[0]);
    assume (u_member.time_q == time_now[1]);
    assume (u_member.age_q == age_now[1]);
  end

  // ===========================================================================
  // Settings
  // ===========================================================================

  // The period, lease and retransmit registers are cut in the .sby and held
  // at the scaled values here.
  always_comb begin
    assume (u_coordinator.period_q == Period);
    assume (u_coordinator.lease_q == Lease);
    assume (u_coordinator.retry_q == Retry);
    assume (u_member.period_q == Period);
    assume (u_member.lease_q == Lease);
    assume (u_member.retry_q == Retry);
  end

  // Board, floors and caps of the coordinator may change in any cycle to any
  // value that the register rules accept. ENABLE is free in both sockets.
  logic [BoardW:0] floor_sum;

  assign floor_sum = (BoardW + 1)'(cfg_i[0].floor[0]) + (BoardW + 1)'(cfg_i[0].floor[1]);

  always_comb begin
    for (int s = 0; s < NumSockets; s++) begin
      assume (cfg_i[0].floor[s] >= FloorMin);
      assume (cfg_i[0].cap[s] >= cfg_i[0].floor[s]);
    end
    assume (floor_sum <= (BoardW + 1)'(cfg_i[0].board));
    assume (!cfg_i[0].clear);
    assume (!cfg_i[1].clear);
  end

  // ===========================================================================
  // Average and demand
  // ===========================================================================

  // The PL1 average moves only towards the ceiling of its socket
  budget_t [Sockets-1:0] average_q;

  always_ff @(posedge clk_i) begin
    average_q <= average_i;
  end

  always_comb begin
    if (!first_q) begin
      for (int s = 0; s < Sockets; s++) begin
        if (average_q[s] <= ceiling[s]) begin
          assume (average_i[s] >= average_q[s] && average_i[s] <= ceiling[s]);
        end else begin
          assume (average_i[s] <= average_q[s] && average_i[s] >= ceiling[s]);
        end
      end
    end
  end

  // ===========================================================================
  // Channel
  // ===========================================================================

  // Each direction keeps its order in a queue of two beats. In every cycle the
  // head is delivered, dropped or held, and a beat leaves within LinkDelay
  // cycles of its acceptance. Nothing is corrupted or repeated.
  beat_bits_t [Sockets-1:0][Slots-1:0] slot_q;
  wait_t      [Sockets-1:0][Slots-1:0] wait_q;
  logic       [Sockets-1:0][1:0]       used_q;
  logic       [Sockets-1:0]            push;
  logic       [Sockets-1:0]            pop;

  always_comb begin
    for (int d = 0; d < Sockets; d++) begin
      tx_ready[d]  = accept_i[d] && used_q[d] != 2'(Slots);
      push[d]      = tx_valid[d] && tx_ready[d];
      pop[d]       = used_q[d] != '0 && action_i[d] != Keep;
      rx_valid[1 - d] = used_q[d] != '0 && action_i[d] == Deliver;
      rx_data[1 - d]  = slot_q[d][0];
    end
  end

  always_comb begin
    for (int d = 0; d < Sockets; d++) begin
      assume (action_i[d] inside {Keep, Drop, Deliver});
      if (used_q[d] != '0 && wait_q[d][0] >= wait_t'(LinkDelay - 1)) begin
        assume (action_i[d] != Keep);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < Sockets; d++) begin
      if (first_q) begin
        used_q[d] <= '0;
      end else begin
        beat_bits_t [Slots-1:0] slots;
        wait_t      [Slots-1:0] waits;
        logic       [1:0]       used;
        slots = slot_q[d];
        waits = wait_q[d];
        used  = used_q[d];

        // head leaves
        if (pop[d]) begin
          slots[0] = slots[1];
          waits[0] = waits[1];
          used     = used - 1'b1;
        end

        // time in flight
        for (int k = 0; k < Slots; k++) begin
          waits[k] = waits[k] + 1'b1;
        end

        // accepted beat
        if (push[d]) begin
          slots[used[0]] = tx_data[d];
          waits[used[0]] = '0;
          used           = used + 1'b1;
        end

        slot_q[d] <= slots;
        wait_q[d] <= waits;
        used_q[d] <= used;
      end
    end
  end

  // ===========================================================================
  // Grants taken by each member
  // ===========================================================================

  // The beats that each member is handed are followed from the link, or for
  // socket 0 from the coordinator inside the unit. A beat is taken by the
  // member one cycle later and applied in that cycle, and SBX_GRANTS counts
  // the application one cycle after that.
  logic          [Sockets-1:0] handed;
  logic          [Sockets-1:0][55:0] handed_body;
  logic          [Sockets-1:0] enabled;

  assign handed[0]      = u_coordinator.member_valid;
  assign handed_body[0] = u_coordinator.member_body;
  assign handed[1]      = u_member.member_valid;
  assign handed_body[1] = u_member.member_body;
  assign enabled[0]     = u_coordinator.enable_q;
  assign enabled[1]     = u_member.enable_q;

  logic       [Sockets-1:0]       staged_q;
  beat_t      [Sockets-1:0]       staged_beat_q;
  logic       [Sockets-1:0]       taken_q;
  beat_t      [Sockets-1:0]       taken_beat_q;
  sbx_count_t [Sockets-1:0]       grants_q;
  logic       [Sockets-1:0]       synced_q;
  number_t    [Sockets-1:0]       epoch_q;
  logic       [Sockets-1:0]       applied_q;
  number_t    [Sockets-1:0]       last_q;
  logic       [Sockets-1:0]       counted;
  coord_payload_t [Sockets-1:0]   taken_payload;

  always_comb begin
    for (int s = 0; s < Sockets; s++) begin
      taken_payload[s] = coord_payload_t'(taken_beat_q[s].payload);
      counted[s]       = !first_q && rst_ni[s] && status[s].grants != grants_q[s];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Sockets; s++) begin
      grants_q[s]      <= status[s].grants;
      staged_beat_q[s] <= beat_t'({8'h00, handed_body[s]});
      taken_beat_q[s]  <= staged_beat_q[s];
      if (first_q || !rst_ni[s]) begin
        staged_q[s]  <= 1'b0;
        taken_q[s]   <= 1'b0;
        synced_q[s]  <= 1'b0;
        epoch_q[s]   <= '0;
        applied_q[s] <= 1'b0;
        last_q[s]    <= '0;
      end else begin
        staged_q[s] <= handed[s] && enabled[s];
        taken_q[s]  <= staged_q[s] && enabled[s];

        // RESYNC of a new epoch
        if (taken_q[s] && taken_beat_q[s].kind == MsgResync &&
            (!synced_q[s] || taken_payload[s].epoch != epoch_q[s])) begin
          synced_q[s]  <= 1'b1;
          epoch_q[s]   <= taken_payload[s].epoch;
          applied_q[s] <= 1'b0;
        end

        // grant applied
        if (counted[s]) begin
          applied_q[s] <= 1'b1;
          last_q[s]    <= taken_payload[s].seq;
        end

        // disable clears RESYNCED
        if (!enabled[s]) begin
          synced_q[s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [BoardW:0] ceiling_sum;

  assign ceiling_sum = (BoardW + 1)'(ceiling[0]) + (BoardW + 1)'(ceiling[1]);

  always_ff @(posedge clk_i) begin
    if (!first_q) begin
      ceilings_within_board : assert (ceiling_sum <= (BoardW + 1)'(status[0].board_in_force));
      coordinator_above_floor : assert (ceiling[0] >= FloorMin);
      member_above_floor : assert (ceiling[1] >= FloorMin);
    end
  end

  for (genvar s = 0; s < Sockets; s++) begin : g_order
    always_ff @(posedge clk_i) begin
      if (counted[s]) begin
        grant_once_in_order : assert (taken_q[s] && taken_beat_q[s].kind == MsgGrant &&
                                      synced_q[s] && taken_payload[s].epoch == epoch_q[s] &&
                                      taken_payload[s].seq == (applied_q[s] ? last_q[s] + 1'b1
                                                                            : '0));
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // The member joins again after a reset and the coordinator starts its
  // second epoch, one above the first.
  logic member_epoch_change;

  assign member_epoch_change = rst_ni[1] && status[1].resynced && status[1].epoch == 4'd2;

  always_ff @(posedge clk_i) begin
    if (!first_q) begin
      member_grant : cover (counted[1]);
      member_new_epoch : cover (member_epoch_change);
    end
  end

endmodule
