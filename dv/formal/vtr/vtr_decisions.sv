// =============================================================================
// vtr_decisions.sv : proof harness for the trim decisions of one cluster
// =============================================================================

module vtr_decisions
  import pmc_pkg::*;
#(
    parameter  int unsigned NumClusters        = 1,
    parameter  int unsigned MonitorsPerCluster = 2,
    localparam int unsigned NumMonitors        = NumClusters * MonitorsPerCluster,
    localparam int unsigned CountW             = 32,
    localparam int unsigned StatusW            = 3 * NumClusters * CountW
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input vtr_cluster_t [NumClusters-1:0] cfg_i,
    input logic                           strobe_i,
    input mon_code_t    [NumClusters-1:0] cluster_min_i,
    input logic         [NumMonitors-1:0] warning_i,
    input logic         [NumMonitors-1:0] emergency_i,
    input logic         [NumClusters-1:0] droop_busy_i,
    input seq_trim_t    [NumClusters-1:0] seq_i,
    input logic         [NumClusters-1:0] clear_i,
    input logic         [NumClusters-1:0] transfer_ok_i
);

  trim_cmd_e   [NumClusters-1:0] cmd;
  vtr_window_t [NumClusters-1:0] window;
  logic        [    StatusW-1:0] status;

  pmc_vtr #(
      .NumClusters       (NumClusters),
      .MonitorsPerCluster(MonitorsPerCluster)
  ) u_vtr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .strobe_i     (strobe_i),
      .cluster_min_i(cluster_min_i),
      .warning_i    (warning_i),
      .emergency_i  (emergency_i),
      .droop_busy_i (droop_busy_i),
      .seq_i        (seq_i),
      .clear_i      (clear_i),
      .transfer_ok_i(transfer_ok_i),
      .cmd_o        (cmd),
      .window_o     (window),
      .status_o     (status)
  );

  // ===========================================================================
  // Reset once at the start
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ===========================================================================
  // Settings within the register rules
  // ===========================================================================

  logic  [NumClusters-1:0] enable_q1;
  trim_t [NumClusters-1:0] limit_q1;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClusters; c++) begin
      enable_q1[c] <= cfg_i[c].enable;
      limit_q1[c]  <= cfg_i[c].limit;
    end
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_settings
    always_comb begin
      assume (cfg_i[c].window >= 1 && cfg_i[c].window <= 256);
      assume (cfg_i[c].backoff >= 1);
      assume (cfg_i[c].lower <= cfg_i[c].upper);
      // a VTR_LIMIT write is refused unless ENABLE is 0
      if (!first_q && cfg_i[c].limit != limit_q1[c]) begin
        assume (!enable_q1[c] && !cfg_i[c].enable);
      end
    end
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic      [NumClusters-1:0]             restart_q1;
  logic      [NumClusters-1:0]             take_q1;
  mon_code_t [NumClusters-1:0]             taken_q1;
  logic      [NumClusters-1:0]             clear_q1;
  trim_cmd_e [NumClusters-1:0]             cmd_q1;
  logic      [NumClusters-1:0][CountW-1:0] lowered_q1;
  logic      [NumClusters-1:0][CountW-1:0] raised_q1;
  logic      [NumClusters-1:0][CountW-1:0] backoffs_q1;
  logic      [NumClusters-1:0][CountW-1:0] lowered;
  logic      [NumClusters-1:0][CountW-1:0] raised;
  logic      [NumClusters-1:0][CountW-1:0] backoffs;

  assign {lowered, raised, backoffs} = status;

  for (genvar c = 0; c < NumClusters; c++) begin : g_history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        restart_q1[c]  <= 1'b0;
        take_q1[c]     <= 1'b0;
        taken_q1[c]    <= '1;
        clear_q1[c]    <= 1'b0;
        cmd_q1[c]      <= TrimKeep;
        lowered_q1[c]  <= '0;
        raised_q1[c]   <= '0;
        backoffs_q1[c] <= '0;
      end else begin
        restart_q1[c]  <= window[c].restart;
        take_q1[c]     <= window[c].take;
        taken_q1[c]    <= u_vtr.g_cluster[c].u_cluster.window_minimum;
        clear_q1[c]    <= clear_i[c];
        cmd_q1[c]      <= cmd[c];
        lowered_q1[c]  <= lowered[c];
        raised_q1[c]   <= raised[c];
        backoffs_q1[c] <= backoffs[c];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar c = 0; c < NumClusters; c++) begin : g_cluster
    logic [8:0] count;
    mon_code_t minimum;

    assign count   = u_vtr.g_cluster[c].u_cluster.count_q;
    assign minimum = u_vtr.g_cluster[c].u_cluster.minimum_q;

    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q) begin
        RestartClearsWindow : assert (!restart_q1[c] || (count == '0 && minimum == '1));
        TakeKeepsMinimum : assert (!take_q1[c] || minimum == taken_q1[c]);
        CommandRestartsWindow : assert (cmd_q1[c] == TrimKeep || (count == '0 && minimum == '1));

        LoweredCounted :
        assert (lowered[c] == (clear_q1[c] ? CountW'(cmd_q1[c] == TrimLower) :
                               (cmd_q1[c] == TrimLower && lowered_q1[c] != '1) ?
                               lowered_q1[c] + 1 : lowered_q1[c]));
        RaisedCounted :
        assert (raised[c] == (clear_q1[c] ? CountW'(cmd_q1[c] == TrimRaise) :
                              (cmd_q1[c] == TrimRaise && raised_q1[c] != '1) ?
                              raised_q1[c] + 1 : raised_q1[c]));
        BackoffsCounted :
        assert (backoffs[c] == (clear_q1[c] ? CountW'(cmd_q1[c] == TrimBackoff) :
                                (cmd_q1[c] == TrimBackoff && backoffs_q1[c] != '1) ?
                                backoffs_q1[c] + 1 : backoffs_q1[c]));
      end
    end
  end

endmodule
