// =============================================================================
// pmc_loop_regulator.sv : regulator model with slewed rails
// =============================================================================

module pmc_loop_regulator
  import pmc_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // settings
  input  logic [15:0]                       step_cycles_i,
  input  logic [15:0]                       settle_cycles_i,
  input  logic [VidW-1:0]                   initial_vid_i,

  // request and acknowledge
  input  logic                              req_valid_i,
  output logic                              req_ready_o,
  input  logic [RailW-1:0]                  req_rail_i,
  input  logic [VidW-1:0]                   req_vid_i,
  input  logic [TagW-1:0]                   req_tag_i,
  output logic                              ack_valid_o,
  output logic [RailW-1:0]                  ack_rail_o,
  output logic [TagW-1:0]                   ack_tag_o,

  // rail voltage now
  output logic [NumRails-1:0][VidW-1:0]     vid_o,
  output logic [31:0]                       violations_o
);

  `include "pmc_assert.svh"

  localparam int unsigned Capacity = 2;

  logic [NumRails-1:0][VidW-1:0] level_q;
  logic [NumRails-1:0][VidW-1:0] target_q;
  logic [NumRails-1:0][TagW-1:0] tag_q;
  logic [NumRails-1:0]           active_q;
  logic [NumRails-1:0][15:0]     timer_q;
  logic                          waiting_q;
  logic [RailW-1:0]              waiting_rail_q;
  logic [VidW-1:0]               waiting_vid_q;
  logic [TagW-1:0]               waiting_tag_q;
  logic [31:0]                   violations_q;

  int unsigned busy;

  always_comb begin
    busy = 0;
    for (int r = 0; r < NumRails; r++) busy += int'(active_q[r]);
  end

  assign req_ready_o = busy < Capacity;

  // ---- Rails ---------------------------------------------------------------
  // A rail moves one VID per step_cycles_i toward its newest target, waits
  // settle_cycles_i and then acknowledges. One acknowledge leaves per cycle,
  // lowest rail first, so a second finished rail waits a cycle.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRails; r++) begin
        level_q[r]  <= initial_vid_i;
        target_q[r] <= initial_vid_i;
      end
      tag_q        <= '0;
      active_q     <= '0;
      timer_q      <= '0;
      ack_valid_o  <= 1'b0;
      ack_rail_o   <= '0;
      ack_tag_o    <= '0;
      waiting_q    <= 1'b0;
      violations_q <= '0;
    end else begin
      logic acked;
      logic accepting;
      acked     = 1'b0;
      accepting = req_valid_i && req_ready_o;
      ack_valid_o <= 1'b0;

      for (int r = 0; r < NumRails; r++) begin
        if (active_q[r]) begin
          if (level_q[r] != target_q[r]) begin
            if (timer_q[r] + 1 >= step_cycles_i) begin
              level_q[r] <= level_q[r] < target_q[r] ? level_q[r] + 1'b1 : level_q[r] - 1'b1;
              timer_q[r] <= '0;
            end else begin
              timer_q[r] <= timer_q[r] + 1'b1;
            end
          end else if (timer_q[r] < settle_cycles_i) begin
            timer_q[r] <= timer_q[r] + 1'b1;
          end else if (!acked && !(accepting && req_rail_i == RailW'(r))) begin
            acked       = 1'b1;
            ack_valid_o <= 1'b1;
            ack_rail_o  <= RailW'(r);
            ack_tag_o   <= tag_q[r];
            active_q[r] <= 1'b0;
          end
        end
      end

      // acceptance, a newer request of a rail replaces its target
      if (accepting) begin
        if (req_rail_i >= RailW'(NumRails) || req_vid_i > VidW'(VidMax)) begin
          violations_q <= violations_q + 1;
        end else begin
          target_q[req_rail_i] <= req_vid_i;
          tag_q[req_rail_i]    <= req_tag_i;
          active_q[req_rail_i] <= 1'b1;
          timer_q[req_rail_i]  <= '0;
        end
      end

      // a request must stay unchanged until it is accepted
      if (waiting_q && (!req_valid_i || req_rail_i != waiting_rail_q || req_vid_i != waiting_vid_q
                        || req_tag_i != waiting_tag_q)) begin
        violations_q <= violations_q + 1;
      end
      waiting_q      <= req_valid_i && !req_ready_o;
      waiting_rail_q <= req_rail_i;
      waiting_vid_q  <= req_vid_i;
      waiting_tag_q  <= req_tag_i;
    end
  end

  assign vid_o        = level_q;
  assign violations_o = violations_q;

  `PMC_ASSERT(RegulatorCapacity, busy <= Capacity)

endmodule
