// =============================================================================
// pmc_bud.sv : water-fill of the package budget
// =============================================================================

module pmc_bud
  import pmc_pkg::BudgetW;
  import pmc_pkg::WeightW;
  import pmc_pkg::budget_t;
  import pmc_pkg::budget_sum_t;
  import pmc_pkg::budget_entry_t;
  import pmc_pkg::budget_req_t;
  import pmc_pkg::commit_rsp_t;
  import pmc_pkg::timebase_t;
#(
    parameter int unsigned NumDomains = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           enable_i,
    // interval number, thermal strobe and request reason are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t                      timebase_i,
    input budget_req_t                    budget_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NumDomains-1:0] hot_i,
    input budget_t       [NumDomains-1:0] demand_i,
    input budget_entry_t [NumDomains-1:0] table_i,
    input logic                           commit_i,
    // LIM_PL1, for the socket demand only; open where no exchange reads it
    input budget_t                        pl1_i = '1,

    output commit_rsp_t                  commit_o,
    output budget_sum_t                  floor_sum_o,
    output logic                         busy_o,
    output logic                         grant_valid_o,
    output logic                         grant_drop_o,
    output budget_t                      budget_o,
    output budget_t     [NumDomains-1:0] grant_o,
    output budget_t                      socket_demand_o
);

  `include "pmc_assert.svh"

  localparam int unsigned LevelW = 32;
  localparam int unsigned ProductW = LevelW + WeightW;
  localparam int unsigned BitIdxW = $clog2(LevelW);

  localparam budget_t BudgetMax = '1;

  typedef logic [ProductW-1:0] product_t;

  typedef enum logic [2:0] {
    PhaseShare   = 3'd0,
    PhaseCap     = 3'd1,
    PhaseTrial   = 3'd2,
    PhaseGrant   = 3'd3,
    PhaseSum     = 3'd4,
    PhasePublish = 3'd5
  } phase_e;

  function automatic budget_sum_t floor_total(input budget_entry_t [NumDomains-1:0] entries);
    budget_sum_t total;
    total = '0;
    for (int d = 0; d < NumDomains; d++) total += budget_sum_t'(entries[d].floor);
    return total;
  endfunction

  function automatic budget_sum_t budget_total(input budget_t [NumDomains-1:0] values);
    budget_sum_t total;
    total = '0;
    for (int d = 0; d < NumDomains; d++) total += budget_sum_t'(values[d]);
    return total;
  endfunction

  // ===========================================================================
  // Active table and commits
  // ===========================================================================

  budget_entry_t [NumDomains-1:0] table_q;
  budget_entry_t [NumDomains-1:0] active_q;
  budget_sum_t                    floor_sum_q;
  commit_rsp_t                    commit_q;
  budget_sum_t                    shadow_sum;
  logic                           shadow_bad;
  logic                           commit_point;

  // The commit check reads a registered copy of the shadow to keep the input
  // ports off the floor-sum adder. The copy matches at every commit point
  // because the register block refuses shadow writes while a commit is pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) table_q <= '0;
    else table_q <= table_i;
  end

  always_comb begin
    shadow_sum = floor_total(table_q);
    shadow_bad = shadow_sum > budget_sum_t'(BudgetMax);
    for (int d = 0; d < NumDomains; d++) begin
      if (table_q[d].floor > table_q[d].cap) shadow_bad = 1'b1;
    end
  end

  assign commit_point = timebase_i.boundary & timebase_i.tick & commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      floor_sum_q <= '0;
      commit_q    <= '0;
    end else begin
      commit_q.done    <= commit_point & ~shadow_bad;
      commit_q.refused <= commit_point & shadow_bad;
      commit_q.failed  <= 1'b0;
      if (commit_point && !shadow_bad) begin
        active_q    <= table_q;
        floor_sum_q <= shadow_sum;
      end
    end
  end

  assign commit_o    = commit_q;
  assign floor_sum_o = floor_sum_q;

  // ===========================================================================
  // Pass control
  // ===========================================================================

  logic                           start;
  budget_t                        request_budget;
  budget_t                        start_budget;
  logic                           start_drop;
  logic                           running_q;
  phase_e                         phase_q;
  logic          [   BitIdxW-1:0] bit_q;
  logic                           accept;
  logic                           published_q;

  budget_t                        pass_budget_q;
  budget_entry_t [NumDomains-1:0] pass_entry_q;
  budget_t       [NumDomains-1:0] pass_demand_q;
  logic          [NumDomains-1:0] pass_hot_q;

  // An alert never raises the budget in force. Until the first publication
  // after reset no budget is in force, and the alert request is taken alone.
  // A request computed against an older floor sum is raised to the active one.
  assign start = budget_i.start & enable_i;
  assign request_budget = (budget_i.alert && published_q && budget_o < budget_i.budget) ?
                          budget_o : budget_i.budget;
  assign start_budget = (floor_sum_q > budget_sum_t'(request_budget)) ?
                        budget_t'(floor_sum_q) : request_budget;
  assign start_drop = budget_i.alert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      phase_q       <= PhaseShare;
      bit_q         <= '0;
      pass_budget_q <= '0;
      pass_entry_q  <= '0;
      pass_demand_q <= '0;
      pass_hot_q    <= '0;
    end else if (start) begin
      running_q     <= 1'b1;
      phase_q       <= PhaseShare;
      bit_q         <= BitIdxW'(LevelW - 1);
      pass_budget_q <= start_budget;
      pass_entry_q  <= active_q;
      pass_demand_q <= demand_i;
      pass_hot_q    <= hot_i;
    end else if (running_q) begin
      unique case (phase_q)
        PhaseShare:   phase_q <= PhaseCap;
        PhaseCap:     phase_q <= PhaseTrial;
        PhaseTrial:   phase_q <= PhaseGrant;
        PhaseGrant:   phase_q <= PhaseSum;
        PhaseSum: begin
          bit_q   <= bit_q - 1'b1;
          phase_q <= (bit_q == '0) ? PhasePublish : PhaseTrial;
        end
        PhasePublish: running_q <= 1'b0;
        default:      running_q <= 1'b0;
      endcase
    end
  end

  assign busy_o = running_q;

  // ===========================================================================
  // Bisection datapath
  // ===========================================================================

  budget_t     [NumDomains-1:0] share_q;
  budget_t     [NumDomains-1:0] cap_q;
  product_t    [NumDomains-1:0] product_q;
  product_t    [NumDomains-1:0] trial_q;
  budget_t     [NumDomains-1:0] try_grant_q;
  budget_t     [NumDomains-1:0] grant_q;
  budget_sum_t                  try_sum;

  assign try_sum = budget_total(try_grant_q);
  assign accept  = try_sum <= budget_sum_t'(pass_budget_q);

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    budget_t  share;
    budget_t  cap_limit;
    product_t trial_sum;
    budget_t  trial_level;
    budget_t  trial_capped;
    budget_t  trial_grant;

    // hot share
    assign share = budget_t'(((WeightW + BudgetW)'(pass_entry_q[d].weight) * pass_budget_q) >> WeightW);

    // effective cap
    always_comb begin
      cap_limit = pass_entry_q[d].cap;
      if (pass_demand_q[d] < cap_limit) cap_limit = pass_demand_q[d];
      if (pass_hot_q[d] && share_q[d] < cap_limit) cap_limit = share_q[d];
    end

    // trial level, one weight step above the kept product
    assign trial_sum = product_q[d] + (product_t'(pass_entry_q[d].weight) << bit_q);

    // grant at the trial level
    assign trial_level  = (|trial_q[d][ProductW-1:ProductW-WeightW]) ?
                          BudgetMax : trial_q[d][WeightW+:BudgetW];
    assign trial_capped = (trial_level < cap_q[d]) ? trial_level : cap_q[d];
    assign trial_grant  = (trial_capped > pass_entry_q[d].floor) ?
                          trial_capped : pass_entry_q[d].floor;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_q[d]     <= '0;
        cap_q[d]       <= '0;
        product_q[d]   <= '0;
        trial_q[d]     <= '0;
        try_grant_q[d] <= '0;
        grant_q[d]     <= '0;
      end else if (start) begin
        product_q[d] <= '0;
        grant_q[d]   <= active_q[d].floor;
      end else if (running_q) begin
        unique case (phase_q)
          PhaseShare: share_q[d] <= share;
          PhaseCap: cap_q[d] <= cap_limit;
          PhaseTrial: trial_q[d] <= trial_sum;
          PhaseGrant: try_grant_q[d] <= trial_grant;
          PhaseSum: begin
            if (accept) begin
              product_q[d] <= trial_q[d];
              grant_q[d]   <= try_grant_q[d];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Publication
  // ===========================================================================

  logic                     grant_valid_q;
  logic                     grant_drop_q;
  budget_t                  budget_q;
  budget_t [NumDomains-1:0] grant_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_drop_q  <= 1'b0;
      published_q   <= 1'b0;
      budget_q      <= '0;
      grant_out_q   <= '0;
    end else begin
      grant_valid_q <= 1'b0;
      grant_drop_q  <= 1'b0;
      if (start) begin
        if (start_drop) begin
          grant_drop_q <= 1'b1;
          published_q  <= 1'b1;
          budget_q     <= start_budget;
          for (int d = 0; d < NumDomains; d++) grant_out_q[d] <= active_q[d].floor;
        end
      end else if (running_q && phase_q == PhasePublish) begin
        grant_valid_q <= 1'b1;
        published_q   <= 1'b1;
        budget_q      <= pass_budget_q;
        grant_out_q   <= grant_q;
      end
    end
  end

  assign grant_valid_o = grant_valid_q;
  assign grant_drop_o  = grant_drop_q;
  assign budget_o      = budget_q;
  assign grant_o       = grant_out_q;

  // ===========================================================================
  // Socket demand
  // ===========================================================================

  // The pass's latched table and demands are summed one domain per cycle
  // from its first running cycle, long before the publication, and the
  // result is published with the grants.
  localparam int unsigned DomainIdxW = $clog2(NumDomains + 1);
  localparam int unsigned DemandSumW = BudgetW + DomainIdxW;

  typedef logic [DemandSumW-1:0] demand_sum_t;

  logic    [DomainIdxW-1:0] sum_index_q;
  logic                     term_valid_q;
  budget_t                  term_q;
  demand_sum_t              demand_sum_q;
  budget_t                  socket_demand_q;
  budget_t                  sum_floor;
  budget_t                  sum_cap;
  budget_t                  sum_request;
  budget_t                  term;
  budget_t                  demand_sat;

  always_comb begin
    sum_floor   = '0;
    sum_cap     = '0;
    sum_request = '0;
    for (int d = 0; d < NumDomains; d++) begin
      if (sum_index_q == DomainIdxW'(d)) begin
        sum_floor   = pass_entry_q[d].floor;
        sum_cap     = pass_entry_q[d].cap;
        sum_request = pass_demand_q[d];
      end
    end
    term = (sum_request < sum_cap) ? sum_request : sum_cap;
    if (term < sum_floor) term = sum_floor;
  end

  assign demand_sat = (demand_sum_q > demand_sum_t'(BudgetMax)) ? BudgetMax
                                                               : budget_t'(demand_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_index_q     <= '0;
      term_valid_q    <= 1'b0;
      term_q          <= '0;
      demand_sum_q    <= '0;
      socket_demand_q <= '0;
    end else if (start) begin
      sum_index_q  <= '0;
      term_valid_q <= 1'b0;
      demand_sum_q <= '0;
    end else if (running_q) begin
      term_valid_q <= sum_index_q < DomainIdxW'(NumDomains);
      if (sum_index_q < DomainIdxW'(NumDomains)) begin
        sum_index_q <= sum_index_q + 1'b1;
        term_q      <= term;
      end
      if (term_valid_q) demand_sum_q <= demand_sum_q + demand_sum_t'(term_q);
      if (phase_q == PhasePublish) begin
        socket_demand_q <= (pl1_i < demand_sat) ? pl1_i : demand_sat;
      end
    end
  end

  assign socket_demand_o = socket_demand_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic grants_at_floor;
  logic kept_at_floor;
  logic tried_at_floor;

  always_comb begin
    grants_at_floor = 1'b1;
    kept_at_floor   = 1'b1;
    tried_at_floor  = 1'b1;
    for (int d = 0; d < NumDomains; d++) begin
      if (grant_out_q[d] < pass_entry_q[d].floor) grants_at_floor = 1'b0;
      if (grant_q[d] < pass_entry_q[d].floor) kept_at_floor = 1'b0;
      if (try_grant_q[d] < pass_entry_q[d].floor) tried_at_floor = 1'b0;
    end
  end

  `PMC_ASSERT(GrantSumWithinBudget, budget_total(grant_out_q) <= budget_sum_t'(budget_q))
  `PMC_ASSERT(PublishedAtFloor, !(grant_valid_q || grant_drop_q) || grants_at_floor)
  `PMC_ASSERT(FloorSumMatchesTable, floor_sum_q == floor_total(active_q))
  `PMC_ASSERT(FloorSumInRange, floor_sum_q <= budget_sum_t'(BudgetMax))
  `PMC_ASSERT(PassFloorsWithinBudget, floor_total(pass_entry_q) <= budget_sum_t'(pass_budget_q))
  `PMC_ASSERT(KeptSumWithinBudget, budget_total(grant_q) <= budget_sum_t'(pass_budget_q))
  `PMC_ASSERT(KeptAtFloor, kept_at_floor)
  `PMC_ASSERT(TriedAtFloor, !(running_q && phase_q == PhaseSum) || tried_at_floor)
  `PMC_ASSERT(NothingPublished, published_q || (budget_q == '0 && grant_out_q == '0 &&
                                                 !grant_valid_q && !grant_drop_q))
  `PMC_ASSERT(PulsesExclusive, !(grant_valid_q && grant_drop_q))
  `PMC_ASSERT(CommitAnswerOne, !(commit_q.done && commit_q.refused))
  `PMC_ASSERT(TableStableAtCommit, !commit_point || table_q == table_i)
  `PMC_ASSERT(SumIndexInRange, sum_index_q <= DomainIdxW'(NumDomains))
  `PMC_ASSERT(DemandSummedBeforePublish, !(running_q && phase_q == PhasePublish) ||
                                        (sum_index_q == DomainIdxW'(NumDomains) && !term_valid_q))
  `PMC_ASSERT_SEQ(DropOnlyOnAlert, grant_drop_q |-> $past(start && budget_i.alert))
  `PMC_ASSERT_SEQ(OutputsHeld, !(grant_valid_q || grant_drop_q) |-> $stable(budget_q) && $stable
                               (grant_out_q))

endmodule
