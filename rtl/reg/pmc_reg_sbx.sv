// =============================================================================
// pmc_reg_sbx.sv : socket budget exchange registers
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg_sbx
  import pmc_pkg::*;
  import pmc_reg_pkg::*;
  import pmc_reg_map_pkg::*;
  import pmc_sbx_pkg::NumSockets;
  import pmc_sbx_pkg::SocketW;
  import pmc_sbx_pkg::SocketCountW;
  import pmc_sbx_pkg::BoardW;
  import pmc_sbx_pkg::PeriodExpW;
  import pmc_sbx_pkg::LeaseExpW;
  import pmc_sbx_pkg::RetryW;
  import pmc_sbx_pkg::board_t;
  import pmc_sbx_pkg::socket_count_t;
  import pmc_sbx_pkg::sbx_cfg_t;
  import pmc_sbx_pkg::sbx_status_t;
(
    input logic clk_i,
    input logic rst_ni,

    // write check in the capture cycle
    input  local_index_t check_index_i,
    input  data_t        check_data_i,
    output logic         refused_o,

    // write and read of the page
    input  reg_write_t   write_i,
    input  local_index_t read_index_i,
    output data_t        read_data_o,

    input  logic        clear_i,
    output sbx_cfg_t    cfg_o,
    input  sbx_status_t status_i
);

  typedef logic [PeriodExpW-1:0] period_t;
  typedef logic [LeaseExpW-1:0]  lease_t;
  typedef logic [RetryW-1:0]     retry_t;
  typedef logic [SocketW-1:0]    socket_index_t;

  localparam int unsigned SocketSelectLsb = 2;
  localparam int unsigned BlockWords      = 64;

  // ===========================================================================
  // Settings
  // ===========================================================================

  logic                     enable_q;
  period_t                  period_q;
  retry_t                   retry_q;
  lease_t                   lease_q;
  board_t                   board_q;
  budget_t [NumSockets-1:0] floor_q;
  budget_t [NumSockets-1:0] cap_q;

  logic          page_write;
  socket_index_t write_socket;
  data_t         wdata;

  assign page_write   = write_i.valid && write_i.block == BlockSbx;
  assign write_socket = write_i.index[SocketW-1:0];
  assign wdata        = write_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= SbxCtrlReset[SbxEnableBit];
      period_q <= PeriodExpW'(SbxPeriodReset);
      retry_q  <= RetryW'(SbxRetryReset);
      lease_q  <= LeaseExpW'(SbxLeaseReset);
      board_q  <= BoardW'(SbxBoardReset);
      floor_q  <= {NumSockets{BudgetW'(SbxFloorReset)}};
      cap_q    <= {NumSockets{BudgetW'(SbxCapReset)}};
    end else if (page_write) begin
      unique case (write_i.index[5:SocketSelectLsb])
        4'd0: begin
          unique case (write_i.index[1:0])
            SbxCtrlWord[1:0]:   enable_q <= wdata[SbxEnableBit];
            SbxPeriodWord[1:0]: period_q <= wdata[PeriodExpW-1:0];
            SbxRetryWord[1:0]:  retry_q  <= wdata[RetryW-1:0];
            SbxLeaseWord[1:0]:  lease_q  <= wdata[LeaseExpW-1:0];
            default: ;
          endcase
        end
        4'd1: if (write_i.index == SbxBoardWord) board_q <= wdata[BoardW-1:0];
        4'd2: floor_q[write_socket] <= wdata[BudgetW-1:0];
        4'd3: cap_q[write_socket] <= wdata[BudgetW-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    cfg_o        = '0;
    cfg_o.enable = enable_q;
    cfg_o.period = period_q;
    cfg_o.retry  = retry_q;
    cfg_o.lease  = lease_q;
    cfg_o.board  = board_q;
    cfg_o.floor  = floor_q;
    cfg_o.cap    = cap_q;
    cfg_o.clear  = clear_i;
  end

  // ===========================================================================
  // Write checks
  // ===========================================================================

  // The floors count only for the sockets in use. A floor write is checked
  // with its new value in place of the old one.
  socket_count_t count;
  socket_index_t check_socket;
  period_t       new_period;
  retry_t        new_retry;
  lease_t        new_lease;
  board_t        new_board;
  budget_t       new_power;
  board_t        floor_sum;
  board_t        floor_sum_new;

  assign count        = status_i.count;
  assign check_socket = check_index_i[SocketW-1:0];
  assign new_period   = check_data_i[PeriodExpW-1:0];
  assign new_retry    = check_data_i[RetryW-1:0];
  assign new_lease    = check_data_i[LeaseExpW-1:0];
  assign new_board    = check_data_i[BoardW-1:0];
  assign new_power    = check_data_i[BudgetW-1:0];

  always_comb begin
    floor_sum     = '0;
    floor_sum_new = '0;
    for (int s = 0; s < NumSockets; s++) begin
      if (SocketCountW'(s) < count) begin
        floor_sum     = floor_sum + BoardW'(floor_q[s]);
        floor_sum_new = floor_sum_new +
                        BoardW'(SocketW'(s) == check_socket ? new_power : floor_q[s]);
      end
    end
  end

  logic period_refused;
  logic retry_refused;
  logic lease_refused;
  logic board_refused;
  logic floor_refused;
  logic cap_refused;

  assign period_refused = new_period < PeriodExpW'(SbxPeriodMin) ||
                          new_period > PeriodExpW'(SbxPeriodMax) ||
                          (LeaseExpW + 1)'(new_period) + (LeaseExpW + 1)'(SbxLeaseGap) >
                          (LeaseExpW + 1)'(lease_q);
  assign retry_refused  = new_retry < RetryW'(SbxRetryMin);
  assign lease_refused  = (LeaseExpW + 1)'(new_lease) <
                          (LeaseExpW + 1)'(period_q) + (LeaseExpW + 1)'(SbxLeaseGap) ||
                          new_lease > LeaseExpW'(SbxLeaseMax);
  assign board_refused  = new_board < floor_sum;
  assign floor_refused  = new_power < BudgetW'(SbxFloorMin) || new_power > cap_q[check_socket] ||
                          floor_sum_new > board_q;
  assign cap_refused    = new_power < floor_q[check_socket];

  always_comb begin
    refused_o = 1'b0;
    unique case (check_index_i[5:SocketSelectLsb])
      4'd0: begin
        unique case (check_index_i[1:0])
          SbxPeriodWord[1:0]: refused_o = period_refused;
          SbxRetryWord[1:0]:  refused_o = retry_refused;
          SbxLeaseWord[1:0]:  refused_o = lease_refused;
          default: ;
        endcase
      end
      4'd1:    refused_o = check_index_i == SbxBoardWord && board_refused;
      4'd2:    refused_o = floor_refused;
      4'd3:    refused_o = cap_refused;
      default: ;
    endcase
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  data_t words[BlockWords];

  always_comb begin
    for (int w = 0; w < BlockWords; w++) words[w] = '0;

    // settings
    words[SbxCtrlWord][SbxEnableBit]     = enable_q;
    words[SbxPeriodWord][PeriodExpW-1:0] = period_q;
    words[SbxRetryWord][RetryW-1:0]      = retry_q;
    words[SbxLeaseWord][LeaseExpW-1:0]   = lease_q;
    words[SbxBoardWord][BoardW-1:0]      = board_q;
    for (int s = 0; s < NumSockets; s++) begin
      words[int'(SbxFloorWord)+s][BudgetW-1:0] = floor_q[s];
      words[int'(SbxCapWord)+s][BudgetW-1:0]   = cap_q[s];
    end

    // member
    words[SbxStatusWord][SbxStatusBoardLsb+:BoardW]         = status_i.board_in_force;
    words[SbxStatusWord][SbxStatusActiveBit]                = status_i.active;
    words[SbxStatusWord][SbxStatusCoordinatorBit]           = status_i.coordinator;
    words[SbxStatusWord][SbxStatusSocketLsb+:SocketW]       = status_i.socket;
    words[SbxStatusWord][SbxStatusCountLsb+:$bits(count)]   = status_i.count;
    words[SbxStatusWord][SbxStatusResyncedBit]              = status_i.resynced;
    words[SbxStatusWord][SbxStatusLeaseBit]                 = status_i.lease_live;
    words[SbxStatusWord][SbxStatusLostBit]                  = status_i.lost;
    words[SbxMemberWord][SbxMemberCeilingLsb+:BudgetW]      = status_i.ceiling;
    words[SbxMemberWord][SbxMemberFloorLsb+:BudgetW]        = status_i.floor;
    words[SbxNumbersWord][SbxNumbersEpochLsb+:4]            = status_i.epoch;
    words[SbxNumbersWord][SbxNumbersSeqLsb+:4]              = status_i.next_seq;
    words[SbxNumbersWord][SbxNumbersReportLsb+:4]           = status_i.report_no;

    // members at the coordinator
    for (int s = 0; s < NumSockets; s++) begin
      words[int'(SbxGrantWord)+s][SbxGrantAckedLsb+:BudgetW]         = status_i.sockets[s].acked;
      words[int'(SbxGrantWord)+s][SbxGrantCountedLsb+:BudgetW]       = status_i.sockets[s].counted;
      words[int'(SbxOutstandingWord)+s][SbxOutGrantLsb+:BudgetW]     = status_i.sockets[s].outstanding_grant;
      words[int'(SbxOutstandingWord)+s][SbxOutValidBit]              = status_i.sockets[s].outstanding;
      words[int'(SbxOutstandingWord)+s][SbxOutStateLsb+:2]           = status_i.sockets[s].state;
      words[int'(SbxOutstandingWord)+s][SbxOutEpochLsb+:4]           = status_i.sockets[s].epoch;
      words[int'(SbxOutstandingWord)+s][SbxOutSeqLsb+:4]             = status_i.sockets[s].seq;
      words[int'(SbxDemandWord)+s][SbxDemandLsb+:BudgetW]            = status_i.sockets[s].demand;
      words[int'(SbxDemandWord)+s][SbxAverageLsb+:BudgetW]           = status_i.sockets[s].average;
    end

    // counts
    words[SbxGrantsWord]  = status_i.grants;
    words[SbxRetriesWord] = status_i.retries;
    words[SbxDroppedWord] = status_i.dropped;
    words[SbxLossesWord]  = status_i.lease_losses;
  end

  assign read_data_o = words[read_index_i];

  // the events go to the interrupt logic, and the data bits above the
  // widest field are not stored
  logic unused_inputs;
  assign unused_inputs = ^{check_data_i[DataW-1:BoardW], status_i.lease_event, status_i.drop_event};

  // ===========================================================================
  // Checks
  // ===========================================================================

  // the register map and the unit agree on the ranges and resets
  `PMC_ASSERT_INIT(PeriodRangeAgrees, PeriodExpW'(SbxPeriodMin) == pmc_sbx_pkg::PeriodMin &&
                                      PeriodExpW'(SbxPeriodMax) == pmc_sbx_pkg::PeriodMax)
  `PMC_ASSERT_INIT(LeaseMaxAgrees, LeaseExpW'(SbxLeaseMax) == pmc_sbx_pkg::LeaseMax)
  `PMC_ASSERT_INIT(RetryMinAgrees, RetryW'(SbxRetryMin) == pmc_sbx_pkg::RetryMin)
  `PMC_ASSERT_INIT(FloorMinAgrees, BudgetW'(SbxFloorMin) == pmc_sbx_pkg::FloorMin)
  `PMC_ASSERT_INIT(ResetsAgree, period_t'(SbxPeriodReset) == pmc_sbx_pkg::PeriodReset &&
                                lease_t'(SbxLeaseReset) == pmc_sbx_pkg::LeaseReset &&
                                retry_t'(SbxRetryReset) == pmc_sbx_pkg::RetryReset &&
                                board_t'(SbxBoardReset) == pmc_sbx_pkg::BoardReset &&
                                budget_t'(SbxCapReset) == pmc_sbx_pkg::CapReset)

  `PMC_ASSERT(LeaseAbovePeriod, (LeaseExpW + 1)'(lease_q) >=
                                (LeaseExpW + 1)'(period_q) + (LeaseExpW + 1)'(SbxLeaseGap))

  for (genvar s = 0; s < NumSockets; s++) begin : g_socket_check
    `PMC_ASSERT(FloorWithinCap, floor_q[s] >= BudgetW'(SbxFloorMin) && floor_q[s] <= cap_q[s])
  end

endmodule
