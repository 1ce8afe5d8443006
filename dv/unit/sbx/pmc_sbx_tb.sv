// =============================================================================
// pmc_sbx_tb.sv : four socket budget exchanges with flat ports
// =============================================================================

module pmc_sbx_tb
  import pmc_pkg::*;
  import pmc_sbx_pkg::*;
#(
    localparam int unsigned CfgW    = $bits(sbx_cfg_t),
    localparam int unsigned StatusW = $bits(sbx_status_t)
) (
    input logic                  clk_i,
    input logic [NumSockets-1:0] rst_ni,

    input socket_count_t                 count_i,
    input logic [NumSockets*CfgW-1:0]    cfg_i,
    input logic [NumSockets*BudgetW-1:0] average_i,
    input logic [NumSockets*BudgetW-1:0] demand_i,

    output logic [NumSockets-1:0]    tx_tvalid_o,
    input  logic [NumSockets-1:0]    tx_tready_i,
    output logic [NumSockets*64-1:0] tx_tdata_o,

    input  logic [NumSockets-1:0]    rx_tvalid_i,
    output logic [NumSockets-1:0]    rx_tready_o,
    input  logic [NumSockets*64-1:0] rx_tdata_i,

    output logic [NumSockets*BudgetW-1:0] ceiling_o,
    output logic [NumSockets-1:0]         active_o,
    output logic [NumSockets*StatusW-1:0] status_o
);

  // ===========================================================================
  // Sockets
  // ===========================================================================

  for (genvar s = 0; s < NumSockets; s++) begin : g_socket
    sbx_cfg_t    cfg;
    sbx_status_t status;

    assign cfg = sbx_cfg_t'(cfg_i[s*CfgW+:CfgW]);
    assign status_o[s*StatusW+:StatusW] = status;

    pmc_sbx u_sbx (
        .clk_i,
        .rst_ni     (rst_ni[s]),
        .socket_i   (socket_t'(s)),
        .count_i,
        .cfg_i      (cfg),
        .tx_tvalid_o(tx_tvalid_o[s]),
        .tx_tready_i(tx_tready_i[s]),
        .tx_tdata_o (tx_tdata_o[s*64+:64]),
        .rx_tvalid_i(rx_tvalid_i[s]),
        .rx_tready_o(rx_tready_o[s]),
        .rx_tdata_i (rx_tdata_i[s*64+:64]),
        .average_i  (average_i[s*BudgetW+:BudgetW]),
        .demand_i   (demand_i[s*BudgetW+:BudgetW]),
        .ceiling_o  (ceiling_o[s*BudgetW+:BudgetW]),
        .active_o   (active_o[s]),
        .status_o   (status)
    );
  end

endmodule
