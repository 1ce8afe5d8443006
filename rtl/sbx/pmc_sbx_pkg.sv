// =============================================================================
// pmc_sbx_pkg.sv : socket budget exchange types and message fields
// =============================================================================

package pmc_sbx_pkg;

  import pmc_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NumSockets   = 4;
  localparam int unsigned SocketW      = 2;
  localparam int unsigned SocketCountW = 3;
  localparam int unsigned BoardW       = 18;     // U11.7 W
  localparam int unsigned PeriodExpW   = 5;
  localparam int unsigned LeaseExpW    = 5;
  localparam int unsigned RetryW       = 16;
  localparam int unsigned NumberW      = 4;
  localparam int unsigned TimeW        = 24;
  localparam int unsigned SbxCountW    = 32;

  localparam int unsigned LinkBound    = 1024;   // D_link
  localparam int unsigned ApplyTime    = 8;      // A
  localparam int unsigned ResetHold    = (1 << 23) + 2 * LinkBound;

  localparam budget_t     FloorMin     = budget_t'(16'h0280);   // F_min, 5 W
  localparam budget_t     CountMax     = budget_t'(16'hFFFF);   // K_max
  localparam budget_t     CapReset     = budget_t'(16'hFA00);   // 500 W
  localparam logic [BoardW-1:0] BoardReset = BoardW'(18'h0FA00);

  localparam logic [PeriodExpW-1:0] PeriodMin   = 5'd10;
  localparam logic [PeriodExpW-1:0] PeriodMax   = 5'd20;
  localparam logic [PeriodExpW-1:0] PeriodReset = 5'd16;
  localparam logic [LeaseExpW-1:0]  LeaseMax    = 5'd23;
  localparam logic [LeaseExpW-1:0]  LeaseReset  = 5'd18;
  localparam logic [RetryW-1:0]     RetryMin    = 16'd2176;
  localparam logic [RetryW-1:0]     RetryReset  = 16'd4096;

  typedef logic [SocketW-1:0]      socket_t;
  typedef logic [SocketCountW-1:0] socket_count_t;
  typedef logic [BoardW-1:0]       board_t;
  typedef logic [NumberW-1:0]      number_t;
  typedef logic [TimeW-1:0]        sbx_time_t;
  typedef logic [SbxCountW-1:0]    sbx_count_t;

  // ===========================================================================
  // Messages
  // ===========================================================================

  typedef enum logic [2:0] {
    MsgUnknown = 3'd0,
    MsgJoin    = 3'd1,
    MsgLeave   = 3'd2,
    MsgReport  = 3'd3,
    MsgAck     = 3'd4,
    MsgResync  = 3'd5,
    MsgGrant   = 3'd6,
    MsgEcho    = 3'd7
  } msg_type_e;

  // member to coordinator, payload bits [48:0]
  typedef struct packed {
    number_t    report_no;
    budget_t    average;
    budget_t    demand;
    number_t    epoch;
    number_t    seq;
    logic       lost;
    logic [3:0] zero;
  } member_payload_t;

  // coordinator to member, payload bits [48:0]
  typedef struct packed {
    number_t                echo_no;
    number_t                epoch;
    number_t                seq;
    budget_t                grant;
    budget_t                floor;
    logic [LeaseExpW-1:0]   lease;
  } coord_payload_t;

  typedef struct packed {
    logic [7:0] crc;
    msg_type_e  kind;
    socket_t    src;
    socket_t    dst;
    logic [48:0] payload;
  } beat_t;

  // CRC-8, x^8 + x^2 + x + 1, bits 55 down to 0, initial value 0
  function automatic logic [7:0] crc8(logic [55:0] data);
    logic [7:0] crc;
    crc = '0;
    for (int i = 55; i >= 0; i--) begin
      logic feedback;
      feedback = crc[7] ^ data[i];
      crc      = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // ===========================================================================
  // Configuration and status
  // ===========================================================================

  typedef enum logic [1:0] {
    SbxAbsent  = 2'd0,
    SbxSyncing = 2'd1,
    SbxActive  = 2'd2,
    SbxExpired = 2'd3
  } sbx_state_e;

  typedef struct packed {
    logic                              enable;
    logic [PeriodExpW-1:0]             period;
    logic [RetryW-1:0]                 retry;
    logic [LeaseExpW-1:0]              lease;
    board_t                            board;
    logic [NumSockets-1:0][BudgetW-1:0] floor;
    logic [NumSockets-1:0][BudgetW-1:0] cap;
    logic                              clear;
  } sbx_cfg_t;

  // one member as the coordinator holds it
  typedef struct packed {
    sbx_state_e state;
    number_t    epoch;
    number_t    seq;
    budget_t    acked;
    logic       outstanding;
    budget_t    outstanding_grant;
    budget_t    counted;
    budget_t    demand;
    budget_t    average;
  } sbx_socket_status_t;

  typedef struct packed {
    logic                                    active;       // count above one
    logic                                    coordinator;  // socket 0 and active
    socket_t                                 socket;
    socket_count_t                           count;
    board_t                                  board_in_force;
    sbx_socket_status_t [NumSockets-1:0]     sockets;
    budget_t                                 ceiling;
    budget_t                                 floor;
    logic                                    resynced;
    logic                                    lease_live;
    logic                                    lost;
    number_t                                 epoch;
    number_t                                 next_seq;
    number_t                                 report_no;
    sbx_count_t                              grants;
    sbx_count_t                              retries;
    sbx_count_t                              dropped;
    sbx_count_t                              lease_losses;
    logic                                    lease_event;
    logic                                    drop_event;
  } sbx_status_t;

endpackage
