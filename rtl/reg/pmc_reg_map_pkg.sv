// =============================================================================
// pmc_reg_map_pkg.sv : register block decode types
// =============================================================================

package pmc_reg_map_pkg;

  import pmc_pkg::*;

  // ===========================================================================
  // Address blocks
  // ===========================================================================

  // Blocks below NumLocalBlocks are read and written inside the register
  // block, the four after them go over the table bus. The three LDO pages
  // and the exchange page are local too but are read through their own
  // multiplexers, which join the others just before the read data flop.
  typedef enum logic [4:0] {
    BlockGlobal   = 5'd0,
    BlockEvt      = 5'd1,
    BlockPwe      = 5'd2,
    BlockTsn      = 5'd3,
    BlockLim      = 5'd4,
    BlockBud      = 5'd5,
    BlockSeq      = 5'd6,
    BlockAcc      = 5'd7,
    BlockCpm      = 5'd8,
    BlockDrp      = 5'd9,
    BlockCpmCore  = 5'd10,
    BlockLeak     = 5'd11,
    BlockDdt      = 5'd12,
    BlockVtr      = 5'd13,
    BlockVtrClear = 5'd14,
    BlockOffset   = 5'd15,
    BlockCal      = 5'd16,
    BlockCoef     = 5'd17,
    BlockPst      = 5'd18,
    BlockLdoCount = 5'd19,
    BlockLdoCore  = 5'd20,
    BlockLdo      = 5'd21,
    BlockSbx      = 5'd22,
    BlockNone     = 5'd23
  } block_e;

  localparam int unsigned NumLocalBlocks = 15;
  localparam int unsigned LocalIndexW = 6;

  typedef logic [LocalIndexW-1:0] local_index_t;
  typedef logic [NumLocalBlocks-1:0][DataW-1:0] block_data_t;

  // ===========================================================================
  // LDO pages
  // ===========================================================================

  // pages 0x0D to 0x0F, selected by paddr_i[9:8] under LdoPagesAddress
  localparam int unsigned NumLdoPages = 3;
  localparam logic [5:0] LdoPagesAddress = 6'b00_0011;
  localparam int unsigned LdoCountPage = 0;
  localparam int unsigned LdoCorePage = 1;
  localparam int unsigned LdoSettingsPage = 2;

  typedef logic [NumLdoPages-1:0][DataW-1:0] ldo_page_data_t;

  // settings page: register in index bits [5:3], cluster in [2:0]
  localparam int unsigned LdoWordSelectLsb = 3;
  localparam logic [2:0] LdoCtrlSelect = 3'd0;
  localparam logic [2:0] LdoLimitSelect = 3'd1;
  localparam logic [2:0] LdoTargetSelect = 3'd2;
  localparam logic [2:0] LdoLoopSelect = 3'd3;
  localparam logic [2:0] LdoFaultSelect = 3'd4;
  localparam logic [2:0] LdoBoostSelect = 3'd6;
  localparam logic [5:0] LdoClearWord = 6'd40;

  // count page: the six counts from word 16, eight words each
  localparam int unsigned LdoCountWord = 16;
  localparam int unsigned NumLdoCounts = 6;

  // ===========================================================================
  // Exchange page
  // ===========================================================================

  // page 0x30, words 0 to 32
  localparam logic [7:0] SbxPage = 8'h30;

  localparam logic [5:0] SbxCtrlWord        = 6'd0;
  localparam logic [5:0] SbxPeriodWord      = 6'd1;
  localparam logic [5:0] SbxRetryWord       = 6'd2;
  localparam logic [5:0] SbxLeaseWord       = 6'd3;
  localparam logic [5:0] SbxBoardWord       = 6'd4;
  localparam logic [5:0] SbxStatusWord      = 6'd5;
  localparam logic [5:0] SbxMemberWord      = 6'd6;
  localparam logic [5:0] SbxNumbersWord     = 6'd7;
  localparam logic [5:0] SbxFloorWord       = 6'd8;
  localparam logic [5:0] SbxCapWord         = 6'd12;
  localparam logic [5:0] SbxGrantWord       = 6'd16;
  localparam logic [5:0] SbxOutstandingWord = 6'd20;
  localparam logic [5:0] SbxDemandWord      = 6'd24;
  localparam logic [5:0] SbxGrantsWord      = 6'd28;
  localparam logic [5:0] SbxRetriesWord     = 6'd29;
  localparam logic [5:0] SbxDroppedWord     = 6'd30;
  localparam logic [5:0] SbxLossesWord      = 6'd31;
  localparam logic [5:0] SbxClearWord       = 6'd32;

  // ===========================================================================
  // Shadow groups
  // ===========================================================================

  // one bit per commit: P-state domains, coefficient clusters, leak, budget
  localparam int unsigned GroupPstLsb = 0;
  localparam int unsigned GroupCoefLsb = GroupPstLsb + NumDomains;
  localparam int unsigned GroupLeak = GroupCoefLsb + NumClusters;
  localparam int unsigned GroupBudget = GroupLeak + 1;
  localparam int unsigned NumGroups = GroupBudget + 1;

  typedef logic [NumGroups-1:0] group_t;

  // ===========================================================================
  // Decoded access and local write
  // ===========================================================================

  typedef struct packed {
    logic                  mapped;
    logic                  read_only;
    logic                  lockable;
    logic                  table_access;
    block_e                block;
    local_index_t          local_index;
    logic [TableAddrW-1:0] table_index;
    group_t                group;
  } decode_t;

  typedef struct packed {
    logic         valid;
    block_e       block;
    local_index_t index;
    data_t        data;
  } reg_write_t;

endpackage
