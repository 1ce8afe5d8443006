// =============================================================================
// pmc_lim_chain_tb.sv : limiter driving the allocator, as in pmc_top
// =============================================================================

module pmc_lim_chain_tb
  import pmc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           enable_i,
    input cfg_lim_t                       cfg_i,
    input estimate_t                      estimate_i,
    input thermal_t                       thermal_i,
    input logic                           alert_i,
    input logic          [NumDomains-1:0] vid_falling_i,
    input timebase_t                      timebase_i,
    input budget_t       [NumDomains-1:0] demand_i,
    input budget_entry_t [NumDomains-1:0] table_i,
    input logic                           commit_i,

    output budget_req_t                  budget_req_o,
    output lim_status_t                  status_o,
    output commit_rsp_t                  commit_o,
    output budget_sum_t                  floor_sum_o,
    output logic                         busy_o,
    output logic                         grant_valid_o,
    output logic                         grant_drop_o,
    output budget_t                      budget_o,
    output budget_t     [NumDomains-1:0] grant_o
);

  budget_sum_t floor_sum;

  pmc_lim u_lim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .cfg_i        (cfg_i),
      .estimate_i   (estimate_i),
      .thermal_i    (thermal_i),
      .alert_i      (alert_i),
      .floor_sum_i  (floor_sum),
      .vid_falling_i(vid_falling_i),
      .budget_o     (budget_req_o),
      .status_o     (status_o)
  );

  pmc_bud #(
      .NumDomains(NumDomains)
  ) u_bud (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .timebase_i   (timebase_i),
      .budget_i     (budget_req_o),
      .hot_i        (thermal_i.hot),
      .demand_i     (demand_i),
      .table_i      (table_i),
      .commit_i     (commit_i),
      .commit_o     (commit_o),
      .floor_sum_o  (floor_sum),
      .busy_o       (busy_o),
      .grant_valid_o(grant_valid_o),
      .grant_drop_o (grant_drop_o),
      .budget_o     (budget_o),
      .grant_o      (grant_o)
  );

  assign floor_sum_o = floor_sum;

endmodule
