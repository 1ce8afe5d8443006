// =============================================================================
// pmc_reg_decode.sv : APB address decode and access attributes
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg_decode
  import pmc_pkg::*;
  import pmc_reg_map_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic    [pmc_reg_pkg::AddrW-1:0] paddr_i,
    output decode_t                          decode_o,
    output block_e                           read_block_o
);

  localparam int unsigned ClusterLsb = 7;
  localparam int unsigned DomainLsb = 6;

  logic         [            7:0] page;
  local_index_t                   word;
  logic         [ TableAddrW-1:0] table_index;
  logic         [ DomainIdxW-1:0] pst_domain;
  logic         [ClusterIdxW-1:0] coef_cluster;

  // byte lanes are ignored
  logic         [            1:0] unused_lanes;

  assign unused_lanes = paddr_i[1:0];
  assign page         = paddr_i[15:8];
  assign word         = paddr_i[7:2];

  // ===========================================================================
  // Table word index
  // ===========================================================================

  always_comb begin
    table_index = '0;
    unique case (paddr_i[15:12])
      4'h1: begin
        if (paddr_i[11:10] == 2'b10) table_index = TableAddrW'(paddr_i[10:2]);
        else table_index = TableAddrW'(paddr_i[9:2]);
      end
      4'h2:    table_index = TableAddrW'(paddr_i[11:2]);
      4'h4:    table_index = TableAddrW'(paddr_i[13:2]);
      default: table_index = '0;
    endcase
  end

  assign pst_domain   = table_index[DomainLsb+:DomainIdxW];
  assign coef_cluster = table_index[ClusterLsb+:ClusterIdxW];

  // ===========================================================================
  // Block and attributes
  // ===========================================================================

  decode_t unit_decode;
  decode_t ldo_decode;

  always_comb begin
    unit_decode             = '0;
    unit_decode.block       = BlockNone;
    unit_decode.local_index = word;
    unit_decode.table_index = table_index;

    unique case (page)

      // global
      8'h00: begin
        unit_decode.block     = BlockGlobal;
        unit_decode.mapped    = word <= 6'd14;
        unit_decode.read_only = word == 6'd0 || word == 6'd14;
        unit_decode.lockable  = word == 6'd1 || word == 6'd4 || word == 6'd8 || word == 6'd10;
      end

      // telemetry ingest
      8'h01: begin
        unit_decode.block     = BlockEvt;
        unit_decode.mapped    = word <= 6'd8;
        unit_decode.read_only = word <= 6'd7;
      end

      // estimator: settings, status, leakage scale, powers
      8'h02: begin
        unit_decode.block = BlockPwe;
        unit_decode.mapped    = word <= 6'd5 || (word >= 6'd8 && word <= 6'd16) ||
                             (word >= 6'd32 && word <= 6'd51);
        unit_decode.read_only = word == 6'd5 || word >= 6'd32;
        unit_decode.lockable = !unit_decode.read_only;
      end

      // thermal
      8'h03: begin
        unit_decode.block     = BlockTsn;
        unit_decode.mapped    = word <= 6'd6 || (word >= 6'd8 && word <= 6'd16);
        unit_decode.read_only = word == 6'd4 || word == 6'd5 || word >= 6'd8;
        unit_decode.lockable  = word <= 6'd3;
      end

      // limiter
      8'h04: begin
        unit_decode.block     = BlockLim;
        unit_decode.mapped    = word <= 6'd21;
        unit_decode.read_only = word >= 6'd17;
        unit_decode.lockable  = word <= 6'd16;
      end

      // allocator: budget table shadow and status
      8'h05: begin
        unit_decode.block = BlockBud;
        unit_decode.mapped    = (word <= 6'd34 && word[1:0] != 2'd3) ||
                             (word >= 6'd36 && word <= 6'd38) ||
                             (word >= 6'd40 && word <= 6'd48);
        unit_decode.read_only = word >= 6'd36;
        unit_decode.lockable = word <= 6'd34;
        unit_decode.group[GroupBudget] = word <= 6'd34;
      end

      // sequencer
      8'h06: begin
        unit_decode.block = BlockSeq;
        unit_decode.mapped    = word <= 6'd8 || (word >= 6'd12 && word <= 6'd18) ||
                             (word >= 6'd20 && word <= 6'd28);
        unit_decode.read_only = word == 6'd16 || word >= 6'd20;
        unit_decode.lockable = (word >= 6'd12 && word <= 6'd14) || word == 6'd18;
      end

      // accounting snapshots
      8'h07: begin
        unit_decode.block     = BlockAcc;
        unit_decode.mapped    = word <= 6'd17 || (word >= 6'd32 && word <= 6'd49);
        unit_decode.read_only = 1'b1;
      end

      // monitor thresholds and cluster minima
      8'h08: begin
        unit_decode.block     = BlockCpm;
        unit_decode.mapped    = word <= 6'd8 || (word >= 6'd16 && word <= 6'd23);
        unit_decode.read_only = word >= 6'd16;
        unit_decode.lockable  = word <= 6'd7;
      end

      // droop response
      8'h09: begin
        unit_decode.block     = BlockDrp;
        unit_decode.mapped    = word <= 6'd7 || word == 6'd8 || (word >= 6'd16 && word <= 6'd23);
        unit_decode.read_only = word >= 6'd8;
        unit_decode.lockable  = word <= 6'd7;
      end

      // di/dt predictor: settings, event counts, clear, status, levels
      8'h0B: begin
        unit_decode.block     = BlockDdt;
        unit_decode.mapped    = word <= 6'd41 || (word >= 6'd48 && word <= 6'd55);
        unit_decode.read_only = word >= 6'd32 && word != 6'd40;
        unit_decode.lockable  = word <= 6'd31;
      end

      // voltage trimming: settings, status, counts
      8'h0C: begin
        unit_decode.block     = BlockVtr;
        unit_decode.mapped    = 1'b1;
        unit_decode.read_only = word >= 6'd32;
        unit_decode.lockable  = word <= 6'd31;
      end

      // VTR_CLEAR, alone on the next page apart from the LDO counts
      8'h0D: begin
        unit_decode.block  = BlockVtrClear;
        unit_decode.mapped = word == 6'd0;
      end

      // core minima
      8'h0A: begin
        unit_decode.block     = BlockCpmCore;
        unit_decode.mapped    = 1'b1;
        unit_decode.read_only = 1'b1;
      end

      // leakage table shadow
      8'h10: begin
        unit_decode.block            = BlockLeak;
        unit_decode.mapped           = 1'b1;
        unit_decode.lockable         = 1'b1;
        unit_decode.group[GroupLeak] = 1'b1;
      end

      // monitor offsets
      8'h14, 8'h15: begin
        unit_decode.block        = BlockOffset;
        unit_decode.mapped       = 1'b1;
        unit_decode.lockable     = 1'b1;
        unit_decode.table_access = 1'b1;
      end

      // sensor calibration, 144 words from 0x1800
      8'h18, 8'h19, 8'h1A: begin
        unit_decode.block        = BlockCal;
        unit_decode.mapped       = table_index < TableAddrW'(NumSensors);
        unit_decode.lockable     = 1'b1;
        unit_decode.table_access = 1'b1;
      end

      default: begin
        // coefficients
        if (paddr_i[15:12] == 4'h2) begin
          unit_decode.block                                  = BlockCoef;
          unit_decode.mapped                                 = 1'b1;
          unit_decode.lockable                               = 1'b1;
          unit_decode.table_access                           = 1'b1;
          unit_decode.group[GroupCoefLsb+int'(coef_cluster)] = 1'b1;
        end

        // P-state tables of domains 0 to 8
        if (paddr_i[15:12] == 4'h4) begin
          unit_decode.block        = BlockPst;
          unit_decode.mapped       = pst_domain < DomainIdxW'(NumDomains);
          unit_decode.lockable     = 1'b1;
          unit_decode.table_access = 1'b1;
          if (unit_decode.mapped) unit_decode.group[GroupPstLsb+int'(pst_domain)] = 1'b1;
        end
      end
    endcase
  end

  // ===========================================================================
  // LDO pages
  // ===========================================================================

  // The LDO words are decoded apart from the other pages and replace their
  // decode only where they are mapped. The read multiplexer of pmc_reg takes
  // its block from the other pages alone, which read zero at every LDO word,
  // so the LDO pages add no logic to the block select of the read path.
  always_comb begin
    ldo_decode             = '0;
    ldo_decode.block       = BlockNone;
    ldo_decode.local_index = word;
    ldo_decode.table_index = table_index;

    unique case (page)
      8'h0D: begin
        ldo_decode.block     = BlockLdoCount;
        ldo_decode.mapped    = word >= 6'd16;
        ldo_decode.read_only = 1'b1;
      end
      8'h0E: begin
        ldo_decode.block     = BlockLdoCore;
        ldo_decode.mapped    = 1'b1;
        ldo_decode.read_only = 1'b1;
      end
      8'h0F: begin
        ldo_decode.block    = BlockLdo;
        ldo_decode.mapped   = word <= 6'd40 || (word >= 6'd48 && word <= 6'd55);
        ldo_decode.lockable = word <= 6'd31 || word >= 6'd48;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Exchange page
  // ===========================================================================

  // Decoded apart like the LDO pages, so the read block select stays as it
  // was. The settings are words 0 to 4 and 8 to 15, SBX_CLEAR is word 32.
  decode_t sbx_decode;

  always_comb begin
    sbx_decode             = '0;
    sbx_decode.block       = BlockNone;
    sbx_decode.local_index = word;
    sbx_decode.table_index = table_index;

    if (page == SbxPage) begin
      sbx_decode.block     = BlockSbx;
      sbx_decode.mapped    = word <= SbxClearWord;
      sbx_decode.read_only = (word >= SbxStatusWord && word < SbxFloorWord) ||
                             (word >= SbxGrantWord && word < SbxClearWord);
      sbx_decode.lockable  = word <= SbxBoardWord || (word >= SbxFloorWord && word < SbxGrantWord);
    end
  end

  always_comb begin
    decode_o = unit_decode;
    if (ldo_decode.mapped) decode_o = ldo_decode;
    else if (sbx_decode.mapped) decode_o = sbx_decode;
  end

  assign read_block_o = unit_decode.block;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(GroupOneHot, $onehot0(decode_o.group))
  `PMC_ASSERT(
      TableBlockLocal,
      decode_o.table_access == (decode_o.block inside {BlockOffset, BlockCal, BlockCoef, BlockPst}))
  `PMC_ASSERT(ReadOnlyNotLocked, !(decode_o.read_only && decode_o.lockable))
  `PMC_ASSERT(LdoWordsApart, !(ldo_decode.mapped && unit_decode.mapped))
  `PMC_ASSERT(SbxWordsApart, !(sbx_decode.mapped && (unit_decode.mapped || ldo_decode.mapped)))

endmodule
