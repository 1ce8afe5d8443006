// =============================================================================
// vtr_trim.sv : trim of one domain under the decisions of its cluster
// =============================================================================

module vtr_trim
  import pmc_pkg::*;
#(
    parameter  int unsigned MonitorsPerCluster = 2,
    parameter  int unsigned Entries            = 4,
    localparam int unsigned CountW             = 32,
    localparam int unsigned StatusW            = 3 * CountW
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input vtr_cluster_t                          cfg_i,
    input logic                                  strobe_i,
    input mon_code_t                             cluster_min_i,
    input logic         [MonitorsPerCluster-1:0] warning_i,
    input logic         [MonitorsPerCluster-1:0] emergency_i,
    input logic                                  droop_busy_i,
    input logic                                  settled_i,
    input logic                                  backoff_ack_i,
    input vid_t                                  implied_i,
    input logic                                  untrimmed_i,
    input logic                                  clear_i,
    input logic                                  transfer_ok_i,
    input logic                                  zero_i,
    input logic                                  forget_i,
    input logic                                  move_i,
    input logic                                  faster_i,
    input entry_idx_t                            goal_entry_i,
    input vid_t                                  goal_vid_i,
    input vid_t                                  move_vid_i,
    input vid_t                                  high_i
);

  trim_cmd_e   [        0:0] cmds;
  trim_cmd_e                 cmd;
  vtr_window_t [        0:0] windows;
  logic        [StatusW-1:0] status;
  seq_trim_t                 seq;
  trim_t                     trim;
  logic                      backoff;
  logic                      deeper;
  trim_t                     memory;

  assign cmd             = cmds[0];
  assign seq.settled     = settled_i;
  assign seq.backoff_ack = backoff_ack_i;
  assign seq.trim        = trim;
  assign seq.implied     = implied_i;
  assign seq.untrimmed   = untrimmed_i;
  assign seq.deeper      = deeper;
  assign seq.memory      = memory;

  pmc_vtr #(
      .NumClusters       (1),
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
      .seq_i        (seq),
      .clear_i      (clear_i),
      .transfer_ok_i(transfer_ok_i),
      .cmd_o        (cmds),
      .window_o     (windows),
      .status_o     (status)
  );

  pmc_seq_trim #(
      .Entries(Entries)
  ) u_trim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (cfg_i.enable),
      .limit_i     (cfg_i.limit),
      .backoff_i   (cfg_i.backoff),
      .cmd_i       (cmd),
      .zero_i      (zero_i),
      .forget_i    (forget_i),
      .settled_i   (settled_i),
      .move_i      (move_i),
      .faster_i    (faster_i),
      .goal_entry_i(goal_entry_i),
      .goal_vid_i  (goal_vid_i),
      .move_vid_i  (move_vid_i),
      .high_i      (high_i),
      .trim_o      (trim),
      .backoff_o   (backoff),
      .deeper_o    (deeper),
      .memory_o    (memory)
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
  // Environment
  // ===========================================================================

  logic  enable_q1;
  trim_t limit_q1;

  always_ff @(posedge clk_i) begin
    enable_q1 <= cfg_i.enable;
    limit_q1  <= cfg_i.limit;
  end

  always_comb begin
    assume (cfg_i.window >= 1 && cfg_i.window <= 256);
    assume (cfg_i.backoff >= 1);
    assume (cfg_i.lower <= cfg_i.upper);

    // a VTR_LIMIT write is refused unless ENABLE is 0
    if (!first_q && cfg_i.limit != limit_q1) begin
      assume (!enable_q1 && !cfg_i.enable);
    end

    // a move without faster_i goes to a lower entry, whose VID is not above the
    // goal's because a commit of a table with a falling VID is refused
    if (move_i && !faster_i) begin
      assume (move_vid_i <= goal_vid_i);
    end

    // pmc_seq holds its goal entry inside the table. forget_i and every change
    // of the goal entry are left free, a superset of what pmc_seq drives.
    assume (goal_entry_i < entry_idx_t'(Entries));
  end

  // ===========================================================================
  // History
  // ===========================================================================

  logic                window_end;
  logic                warning_edge;
  logic                quiet;
  logic                holdoff_zero;
  trim_t [Entries-1:0] memories;
  trim_t               trim_q1;
  logic                end_q1;
  logic                edge_q1;
  trim_cmd_e           cmd_q1;
  logic                quiet_q1;
  logic                holdoff_zero_q1;
  logic                deeper_q1;
  logic                forget_q1;
  logic                settled_q1;
  entry_idx_t          goal_q1;
  trim_t [Entries-1:0] memories_q1;

  assign window_end   = u_vtr.g_cluster[0].u_cluster.window_end;
  assign warning_edge = u_vtr.g_cluster[0].u_cluster.warning_edge;
  assign quiet        = u_vtr.g_cluster[0].u_cluster.quiet;
  assign holdoff_zero = u_vtr.g_cluster[0].u_cluster.holdoff_q == '0;
  assign memories     = u_trim.memory_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q1         <= '0;
      end_q1          <= 1'b0;
      edge_q1         <= 1'b0;
      cmd_q1          <= TrimKeep;
      quiet_q1        <= 1'b0;
      holdoff_zero_q1 <= 1'b0;
      deeper_q1       <= 1'b0;
      forget_q1       <= 1'b0;
      settled_q1      <= 1'b0;
      goal_q1         <= '0;
      memories_q1     <= '0;
    end else begin
      trim_q1         <= trim;
      end_q1          <= window_end;
      edge_q1         <= warning_edge;
      cmd_q1          <= cmd;
      quiet_q1        <= quiet;
      holdoff_zero_q1 <= holdoff_zero;
      deeper_q1       <= deeper;
      forget_q1       <= forget_i;
      settled_q1      <= settled_i;
      goal_q1         <= goal_entry_i;
      memories_q1     <= memories;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      TrimWithinLimit : assert (trim <= cfg_i.limit);
      TrimRisesAtWindowEnd :
      assert (trim <= trim_q1 || (cmd_q1 == TrimLower && quiet_q1 && holdoff_zero_q1 &&
                                  trim_q1 < limit_q1 && (end_q1 || deeper_q1)));
      TrimHoldsOnWarning : assert (!edge_q1 || trim <= trim_q1);
      TrimFallsAfterWarning : assert (!edge_q1 || trim_q1 == '0 || trim < trim_q1);
      DeeperBelowLimit : assert (!deeper || trim < cfg_i.limit);
    end
  end

  // ===========================================================================
  // Memory properties
  // ===========================================================================

  for (genvar e = 0; e < Entries; e++) begin : g_memory
    always_ff @(posedge clk_i) begin
      if (rst_ni && !first_q) begin
        MemoryWithinLimit : assert (memories[e] <= cfg_i.limit);
        MemoryZeroWhileDisabled : assert (enable_q1 || memories[e] == '0);
        MemoryZeroAfterCommand :
        assert (!(cmd_q1 inside {TrimBackoff, TrimClear}) || memories[e] == '0);
        MemoryZeroAfterForget : assert (!forget_q1 || memories[e] == '0);
        MemoryWrittenWhenSettled :
        assert (memories[e] == memories_q1[e] || memories[e] == '0 ||
                (settled_q1 && goal_q1 == entry_idx_t'(e) && memories[e] == trim));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      TrimRises : cover (trim > trim_q1 && trim_q1 != '0);
      TrimFallsOnEdge : cover (edge_q1 && trim_q1 > 1 && trim != '0 && trim < trim_q1);
      TrimAtLimit : cover (trim == cfg_i.limit && trim != '0 && cfg_i.window > 1);
      MemoryStep : cover (trim > trim_q1 && cmd_q1 == TrimLower && !end_q1);
      RaiseAtWindowEnd : cover (cmd == TrimRaise && window_end && cfg_i.window > 1);
      TransferLowers : cover (windows[0].transfer && trim != '0 && !deeper);
      BackoffOnAcknowledge : cover (cmd == TrimBackoff && !warning_edge && trim != '0);
      HoldoffBlocksLower :
      cover (window_end && cmd == TrimKeep &&
                                  u_vtr.g_cluster[0].u_cluster.above_upper &&
                                  u_vtr.g_cluster[0].u_cluster.holdoff_q != '0 && trim < cfg_i.limit);
    end
  end

endmodule
