// =============================================================================
// pmc_seq_pkg.sv : sequencer rows, RAM placement and constants
// =============================================================================

package pmc_seq_pkg;

  import pmc_pkg::*;

  // ===========================================================================
  // RAM placement
  // ===========================================================================

  localparam int unsigned NumRams = 3;
  localparam int unsigned RamWords = 256;
  localparam int unsigned RamAddrW = 8;
  localparam int unsigned RowW = 64;
  localparam int unsigned RamIdxW = 2;
  localparam int unsigned JobCountW = 6;

  // a table access holds the engine for this many cycles
  localparam int unsigned TableCycles = 5;

  // ===========================================================================
  // Unknown operating point
  // ===========================================================================

  localparam logic [VidW-1:0] VidUnknownLow = 8'd0;
  localparam logic [VidW-1:0] VidUnknownHigh = 8'd150;
  localparam logic [VsqW-1:0] VsqUnknown = 16'hB852;
  localparam logic [VinvW-1:0] VinvUnknown = 16'h8E39;
  localparam logic [DivW-1:0] DivUnknown = 8'hFF;

  // ===========================================================================
  // Table row
  // ===========================================================================

  typedef struct packed {
    vinv_t   vinv;
    vsq_t    vsq;
    budget_t nominal;
    div_t    divider;
    vid_t    vid;
  } row_t;

  typedef enum logic [1:0] {
    JobNone  = 2'd0,
    JobTable = 2'd1,
    JobCheck = 2'd2,
    JobCopy  = 2'd3
  } job_e;

  // RAM of bank b of domain d
  function automatic logic [RamIdxW-1:0] ram_of(logic [DomainIdxW-1:0] domain, logic bank);
    logic [DomainIdxW:0] sum;
    sum = {1'b0, domain} + {{DomainIdxW{1'b0}}, bank};
    case (sum)
      5'd0, 5'd3, 5'd6, 5'd9, 5'd12, 5'd15: ram_of = 2'd0;
      5'd1, 5'd4, 5'd7, 5'd10, 5'd13, 5'd16: ram_of = 2'd1;
      default: ram_of = 2'd2;
    endcase
  endfunction

  // first row of bank b of domain d inside its RAM
  function automatic logic [RamAddrW-1:0] base_of(logic [DomainIdxW-1:0] domain, logic bank);
    logic [2:0] slot;
    case (domain)
      4'd0, 4'd1, 4'd2: slot = 3'd0;
      4'd3, 4'd4, 4'd5: slot = 3'd1;
      default:          slot = 3'd2;
    endcase
    if (bank) begin
      slot = slot + 3'd3;
    end
    base_of = {slot, 5'd0};
  endfunction

endpackage
