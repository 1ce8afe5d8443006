// =============================================================================
// pmc_tsn_domain_max.sv : hottest filtered value of one domain
// =============================================================================

`include "pmc_assert.svh"

module pmc_tsn_domain_max
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input temp_t                        filtered_i[SensorsPerDomain],
    input logic  [SensorsPerDomain-1:0] reported_i,

    output temp_t max_o,
    output logic  reported_o
);

  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = SensorsPerDomain / Groups;

  localparam temp_t TempMin = temp_t'(-(2 ** (TempW - 1)));

  function automatic temp_t larger(temp_t a, temp_t b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Stage A: maximum of four
  // ===========================================================================

  temp_t              group_max_q      [Groups];
  logic  [Groups-1:0] group_reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < Groups; g++) begin
        group_max_q[g] <= TempMin;
      end
      group_reported_q <= '0;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        group_max_q[g] <= larger(
            larger(
                filtered_i[GroupSize*g], filtered_i[GroupSize*g+1]
            ),
            larger(
                filtered_i[GroupSize*g+2], filtered_i[GroupSize*g+3])
        );
        group_reported_q[g] <= |reported_i[GroupSize*g+:GroupSize];
      end
    end
  end

  // ===========================================================================
  // Stage B: maximum of the groups
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_o      <= TempMin;
      reported_o <= 1'b0;
    end else begin
      max_o <= larger(
          larger(group_max_q[0], group_max_q[1]), larger(group_max_q[2], group_max_q[3])
      );
      reported_o <= |group_reported_q;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `PMC_ASSERT_INIT(FourGroupsOfFour, Groups * GroupSize == SensorsPerDomain && GroupSize == 4)
  logic [Groups-1:0] group_consistent;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_consistent[g] = group_reported_q[g] || group_max_q[g] == TempMin;
    end
  end

  `PMC_ASSERT(UnreportedGroupIsMinimum, &group_consistent)
  `PMC_ASSERT(UnreportedIsMinimum, reported_o || max_o == TempMin)

endmodule
