// =============================================================================
// pmc_sbx_link.sv : receive checks and transmit register of the exchange
// =============================================================================

module pmc_sbx_link
  import pmc_sbx_pkg::socket_t;
  import pmc_sbx_pkg::socket_count_t;
  import pmc_sbx_pkg::beat_t;
  import pmc_sbx_pkg::crc8;
  import pmc_sbx_pkg::MsgJoin;
  import pmc_sbx_pkg::MsgLeave;
  import pmc_sbx_pkg::MsgReport;
  import pmc_sbx_pkg::MsgAck;
  import pmc_sbx_pkg::MsgResync;
  import pmc_sbx_pkg::MsgGrant;
  import pmc_sbx_pkg::MsgEcho;
#(
    localparam int unsigned BeatW = 64,
    localparam int unsigned BodyW = 56
) (
    input logic clk_i,
    input logic rst_ni,

    input socket_t       socket_i,
    input socket_count_t count_i,
    input logic          enable_i,

    input  logic             rx_tvalid_i,
    output logic             rx_tready_o,
    input  logic [BeatW-1:0] rx_tdata_i,

    output logic             tx_tvalid_o,
    input  logic             tx_tready_i,
    output logic [BeatW-1:0] tx_tdata_o,

    // next beat to send, CRC added here
    input  logic             offer_valid_i,
    input  logic [BodyW-1:0] offer_body_i,
    output logic             offer_ready_o,

    // beats that passed the checks, in the cycle they are taken
    output logic             to_member_o,
    output logic             to_coord_o,
    output logic [BodyW-1:0] body_o,
    output logic             drop_o
);

  `include "pmc_assert.svh"

  // ===========================================================================
  // Receive checks
  // ===========================================================================

  // the payload is read by the member or the coordinator
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t rx_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  crc_ok;
  logic  member_kind;
  logic  coord_kind;
  logic  direction_ok;
  logic  pass;
  logic  taken;

  assign rx_beat     = beat_t'(rx_tdata_i);
  assign crc_ok      = rx_beat.crc == crc8(rx_tdata_i[BodyW-1:0]);
  assign member_kind = rx_beat.kind inside {MsgJoin, MsgLeave, MsgReport, MsgAck};
  assign coord_kind  = rx_beat.kind inside {MsgResync, MsgGrant, MsgEcho};

  // member messages go to socket 0 only, coordinator messages come from it
  assign direction_ok = member_kind ? (socket_i == '0) : (rx_beat.src == '0 && socket_i != '0);

  assign pass = crc_ok && (rx_beat.dst == socket_i) && (member_kind || coord_kind) &&
                (socket_count_t'(rx_beat.src) < count_i) && direction_ok;

  // beats wait while in reset, and are ignored while the exchange is off
  assign rx_tready_o = rst_ni;
  assign taken       = rx_tvalid_i && rx_tready_o && enable_i;
  assign drop_o      = taken && !pass;
  assign to_member_o = taken && pass && coord_kind;
  assign to_coord_o  = taken && pass && member_kind;
  assign body_o      = rx_tdata_i[BodyW-1:0];

  // ===========================================================================
  // Transmit register
  // ===========================================================================

  logic             tx_valid_q;
  logic [BeatW-1:0] tx_data_q;

  assign offer_ready_o = !tx_valid_q || tx_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      tx_data_q  <= '0;
    end else if (offer_ready_o) begin
      tx_valid_q <= offer_valid_i;
      if (offer_valid_i) begin
        tx_data_q <= {crc8(offer_body_i), offer_body_i};
      end
    end
  end

  assign tx_tvalid_o = tx_valid_q;
  assign tx_tdata_o  = tx_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PMC_ASSERT_CLK(ReadyOutOfReset, rx_tready_o == rst_ni, clk_i, 1'b1)
  `PMC_ASSERT_CLK(
      PassedWhenReady, rx_tready_o || !(drop_o || to_member_o || to_coord_o), clk_i, 1'b1)
  `PMC_ASSERT(PassedOneWay, !(to_member_o && to_coord_o))
  `PMC_ASSERT(TakenOnce, !(drop_o && (to_member_o || to_coord_o)))
  `PMC_ASSERT(SentWithCrc, !tx_valid_q || tx_data_q[BeatW-1:BodyW] == crc8(tx_data_q[BodyW-1:0]))
  `PMC_ASSERT_SEQ(BeatHeld, tx_tvalid_o && !tx_tready_i |=> tx_tvalid_o && $stable(tx_tdata_o))

endmodule
