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
    output decode_t                          decode_o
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

  always_comb begin
    decode_o             = '0;
    decode_o.block       = BlockNone;
    decode_o.local_index = word;
    decode_o.table_index = table_index;

    unique case (page)

      // global
      8'h00: begin
        decode_o.block     = BlockGlobal;
        decode_o.mapped    = word <= 6'd14;
        decode_o.read_only = word == 6'd0 || word == 6'd14;
        decode_o.lockable  = word == 6'd1 || word == 6'd4 || word == 6'd8 || word == 6'd10;
      end

      // telemetry ingest
      8'h01: begin
        decode_o.block     = BlockEvt;
        decode_o.mapped    = word <= 6'd8;
        decode_o.read_only = word <= 6'd7;
      end

      // estimator: settings, status, leakage scale, powers
      8'h02: begin
        decode_o.block = BlockPwe;
        decode_o.mapped    = word <= 6'd5 || (word >= 6'd8 && word <= 6'd16) ||
                             (word >= 6'd32 && word <= 6'd51);
        decode_o.read_only = word == 6'd5 || word >= 6'd32;
        decode_o.lockable = !decode_o.read_only;
      end

      // thermal
      8'h03: begin
        decode_o.block     = BlockTsn;
        decode_o.mapped    = word <= 6'd6 || (word >= 6'd8 && word <= 6'd16);
        decode_o.read_only = word == 6'd4 || word == 6'd5 || word >= 6'd8;
        decode_o.lockable  = word <= 6'd3;
      end

      // limiter
      8'h04: begin
        decode_o.block     = BlockLim;
        decode_o.mapped    = word <= 6'd21;
        decode_o.read_only = word >= 6'd17;
        decode_o.lockable  = word <= 6'd16;
      end

      // allocator: budget table shadow and status
      8'h05: begin
        decode_o.block = BlockBud;
        decode_o.mapped    = (word <= 6'd34 && word[1:0] != 2'd3) ||
                             (word >= 6'd36 && word <= 6'd38) ||
                             (word >= 6'd40 && word <= 6'd48);
        decode_o.read_only = word >= 6'd36;
        decode_o.lockable = word <= 6'd34;
        decode_o.group[GroupBudget] = word <= 6'd34;
      end

      // sequencer
      8'h06: begin
        decode_o.block = BlockSeq;
        decode_o.mapped    = word <= 6'd8 || (word >= 6'd12 && word <= 6'd18) ||
                             (word >= 6'd20 && word <= 6'd28);
        decode_o.read_only = word == 6'd16 || word >= 6'd20;
        decode_o.lockable = (word >= 6'd12 && word <= 6'd14) || word == 6'd18;
      end

      // accounting snapshots
      8'h07: begin
        decode_o.block     = BlockAcc;
        decode_o.mapped    = word <= 6'd17 || (word >= 6'd32 && word <= 6'd49);
        decode_o.read_only = 1'b1;
      end

      // monitor thresholds and cluster minima
      8'h08: begin
        decode_o.block     = BlockCpm;
        decode_o.mapped    = word <= 6'd8 || (word >= 6'd16 && word <= 6'd23);
        decode_o.read_only = word >= 6'd16;
        decode_o.lockable  = word <= 6'd7;
      end

      // droop response
      8'h09: begin
        decode_o.block     = BlockDrp;
        decode_o.mapped    = word <= 6'd7 || word == 6'd8 || (word >= 6'd16 && word <= 6'd23);
        decode_o.read_only = word >= 6'd8;
        decode_o.lockable  = word <= 6'd7;
      end

      // di/dt predictor: settings, event counts, clear, status, levels
      8'h0B: begin
        decode_o.block     = BlockDdt;
        decode_o.mapped    = word <= 6'd41 || (word >= 6'd48 && word <= 6'd55);
        decode_o.read_only = word >= 6'd32 && word != 6'd40;
        decode_o.lockable  = word <= 6'd31;
      end

      // voltage trimming: settings, status, counts
      8'h0C: begin
        decode_o.block     = BlockVtr;
        decode_o.mapped    = 1'b1;
        decode_o.read_only = word >= 6'd32;
        decode_o.lockable  = word <= 6'd31;
      end

      // VTR_CLEAR, then the LDO counts
      8'h0D: begin
        if (word == 6'd0) begin
          decode_o.block  = BlockVtrClear;
          decode_o.mapped = 1'b1;
        end else begin
          decode_o.block     = BlockLdoCount;
          decode_o.mapped    = word >= 6'd16 && word <= 6'd55;
          decode_o.read_only = 1'b1;
        end
      end

      // LDO core state
      8'h0E: begin
        decode_o.block     = BlockLdoCore;
        decode_o.mapped    = 1'b1;
        decode_o.read_only = 1'b1;
      end

      // LDO settings, faults and clear
      8'h0F: begin
        decode_o.block    = BlockLdo;
        decode_o.mapped   = word <= 6'd40;
        decode_o.lockable = word <= 6'd31;
      end

      // core minima
      8'h0A: begin
        decode_o.block     = BlockCpmCore;
        decode_o.mapped    = 1'b1;
        decode_o.read_only = 1'b1;
      end

      // leakage table shadow
      8'h10: begin
        decode_o.block            = BlockLeak;
        decode_o.mapped           = 1'b1;
        decode_o.lockable         = 1'b1;
        decode_o.group[GroupLeak] = 1'b1;
      end

      // monitor offsets
      8'h14, 8'h15: begin
        decode_o.block        = BlockOffset;
        decode_o.mapped       = 1'b1;
        decode_o.lockable     = 1'b1;
        decode_o.table_access = 1'b1;
      end

      // sensor calibration, 144 words from 0x1800
      8'h18, 8'h19, 8'h1A: begin
        decode_o.block        = BlockCal;
        decode_o.mapped       = table_index < TableAddrW'(NumSensors);
        decode_o.lockable     = 1'b1;
        decode_o.table_access = 1'b1;
      end

      default: begin
        // coefficients
        if (paddr_i[15:12] == 4'h2) begin
          decode_o.block                                  = BlockCoef;
          decode_o.mapped                                 = 1'b1;
          decode_o.lockable                               = 1'b1;
          decode_o.table_access                           = 1'b1;
          decode_o.group[GroupCoefLsb+int'(coef_cluster)] = 1'b1;
        end

        // P-state tables of domains 0 to 8
        if (paddr_i[15:12] == 4'h4) begin
          decode_o.block        = BlockPst;
          decode_o.mapped       = pst_domain < DomainIdxW'(NumDomains);
          decode_o.lockable     = 1'b1;
          decode_o.table_access = 1'b1;
          if (decode_o.mapped) decode_o.group[GroupPstLsb+int'(pst_domain)] = 1'b1;
        end
      end
    endcase
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT(GroupOneHot, $onehot0(decode_o.group))
  `PMC_ASSERT(
      TableBlockLocal,
      decode_o.table_access == (decode_o.block inside {BlockOffset, BlockCal, BlockCoef, BlockPst}))
  `PMC_ASSERT(ReadOnlyNotLocked, !(decode_o.read_only && decode_o.lockable))

endmodule
