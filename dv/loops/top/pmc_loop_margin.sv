// =============================================================================
// pmc_loop_margin.sv : timing-margin monitor codes from core supply and divider
// =============================================================================

module pmc_loop_margin
  import pmc_pkg::*;
(
  input  logic                                               clk_i,
  input  logic                                               rst_ni,

  // clock now
  input  logic [NumDomains-1:0][DivW-1:0]                    divider_i,

  // supply of every core in 1/16 VID, and each core's extra margin in quarter steps
  input  logic [NumCores-1:0][15:0]                          supply_i,
  input  logic [CoresPerCluster-1:0][7:0]                    spread_i,

  // cluster tables and margin law
  input  logic [NumClusters-1:0][PstateEntries-1:0][VidW-1:0] table_vid_i,
  input  logic [NumClusters-1:0][PstateEntries-1:0][DivW-1:0] table_divider_i,
  input  logic [NumClusters-1:0][7:0]                        margin_i,
  input  logic [7:0]                                         base_i,
  input  logic [7:0]                                         slope_i,
  input  logic [7:0]                                         noise_mask_i,

  output logic [NumMonitors-1:0][MonCodeW-1:0]               code_o
);

  `include "pmc_assert.svh"

  localparam int unsigned PerCluster = NumMonitors / NumClusters;

  logic [31:0]                        noise_q;
  logic [NumClusters-1:0][VidW-1:0]   safe_vid;
  logic [NumMonitors-1:0][MonCodeW-1:0] code_d;

  // ---- Critical VID ----------------------------------------------------------
  // The lowest table VID among the entries at or above the applied divider is
  // the rail that the table deems safe for that clock.

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      safe_vid[c] = VidW'(VidMax);
      for (int e = 0; e < PstateEntries; e++) begin
        if (table_divider_i[c][e] >= divider_i[c] && table_vid_i[c][e] < safe_vid[c]) begin
          safe_vid[c] = table_vid_i[c][e];
        end
      end
    end
  end

  // ---- Codes -----------------------------------------------------------------
  // Monitor m sits m mod 4 codes above the law, so a quarter of each cluster
  // reads the cluster minimum. Monitors 2k and 2k+1 read the supply of core k,
  // in sixteenths of a step, so the law is formed in sixteenths and floored.

  always_comb begin
    for (int m = 0; m < NumMonitors; m++) begin
      int c;
      int k;
      int distance;
      int value;
      c        = m / PerCluster;
      k        = m / 2;
      distance = int'(supply_i[k]) - 16 * (int'(safe_vid[c]) - int'(margin_i[c]))
               + 4 * int'(spread_i[k % CoresPerCluster]);
      value    = int'(base_i) + ((int'(slope_i) * distance) >>> 4) + (m % 4)
               + int'(8'(noise_q >> (m % 32)) & noise_mask_i);
      code_d[m] = value < 0 ? '0 : value > 255 ? 8'hFF : MonCodeW'(value);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_q <= 32'h2545_F491;
      code_o  <= '1;
    end else begin
      noise_q <= (noise_q >> 1) ^ (noise_q[0] ? 32'hA300_0000 : 32'h0);
      code_o  <= code_d;
    end
  end

  `PMC_ASSERT(NoiseAlive, noise_q != '0)

endmodule
