// =============================================================================
// pmc_pwe_coef.sv : coefficient RAM, MAC lanes and table access
// =============================================================================

module pmc_pwe_coef
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // records from pmc_evt
    input  logic    record_valid_i,
    output logic    record_ready_o,
    input  record_t record_i,

    // commits and table bus
    input  logic                          boundary_i,
    input  logic        [NumClusters-1:0] commit_i,
    output commit_rsp_t [NumClusters-1:0] commit_o,
    input  table_req_t                    table_i,
    output table_rsp_t                    table_o,

    output logic          [NumClusters-1:0] valid_o,
    output energy_write_t                   energy_write_o
);

  `include "pmc_assert.svh"

  localparam int unsigned LaneSumW = CoefW + EventW + 1;
  localparam int unsigned PipeDepth = 7;
  localparam int unsigned CoefAddrW = 10;
  localparam int unsigned RowIdxW = 4;

  typedef logic [RowW-1:0] row_addr_t;
  typedef logic [RowBits-1:0] row_t;

  // ===========================================================================
  // Bank and valid bits, commits
  // ===========================================================================

  logic [NumClusters-1:0] bank_q;
  logic [NumClusters-1:0] valid_q;
  logic [NumClusters-1:0] apply_q;
  logic [NumClusters-1:0] copy_pending_q;
  logic [NumClusters-1:0] done_q;
  logic [NumClusters-1:0] copy_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q         <= '0;
      valid_q        <= '0;
      apply_q        <= '0;
      copy_pending_q <= '0;
      done_q         <= '0;
    end else begin
      apply_q        <= {NumClusters{boundary_i}} & commit_i & ~copy_pending_q & ~done_q;
      bank_q         <= bank_q ^ apply_q;
      valid_q        <= valid_q | apply_q;
      copy_pending_q <= (copy_pending_q & ~copy_done) | apply_q;
      done_q         <= copy_done;
    end
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_commit_rsp
    assign commit_o[c].done    = done_q[c];
    assign commit_o[c].refused = 1'b0;
    assign commit_o[c].failed  = 1'b0;
  end

  assign valid_o = valid_q;

  // ===========================================================================
  // Record intake
  // ===========================================================================

  logic                                   pop;
  logic                                   pop_q;
  logic                                   second_q;
  logic [       CoreIdxW-1:0]             record_core_q;
  logic                                   record_bank_q;
  logic                                   record_valid_q;
  logic [CoresPerCluster-1:0][EventW-1:0] delta_low_q;
  logic [CoresPerCluster-1:0][EventW-1:0] delta_high_q;
  logic [    ClusterIdxW-1:0]             record_cluster;

  // Ready is low in reset, but the RAM enable keeps the reset net out of its path, so a record
  // offered in reset starts only a read that the pipeline, held in reset, never uses.
  assign record_ready_o = rst_ni && !pop_q;
  assign pop = record_valid_i && !pop_q;
  assign record_cluster = record_i.core[CoreIdxW-1-:ClusterIdxW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q    <= 1'b0;
      second_q <= 1'b0;
    end else begin
      pop_q    <= pop;
      second_q <= pop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      record_core_q  <= record_i.core;
      record_bank_q  <= bank_q[record_cluster];
      record_valid_q <= valid_q[record_cluster];
      delta_low_q    <= record_i.delta[LanesW-1:0];
      delta_high_q   <= record_i.delta[NumEvents-1:LanesW];
    end
  end

  // ===========================================================================
  // Port arbitration: records, then table bus and copy in turn
  // ===========================================================================

  typedef enum logic [2:0] {
    TableIdle   = 3'd0,
    TableRead   = 3'd1,
    TableData   = 3'd2,
    TableWrite  = 3'd3,
    TableAnswer = 3'd4
  } table_state_e;

  typedef enum logic [1:0] {
    CopyRead  = 2'd0,
    CopyData  = 2'd1,
    CopyWrite = 2'd2
  } copy_state_e;

  table_state_e                   table_state_q;
  copy_state_e                    copy_state_q;
  logic                           copy_active_q;
  logic         [ClusterIdxW-1:0] copy_cluster_q;
  logic         [    RowIdxW-1:0] copy_row_q;
  row_t                           copy_data_q;

  logic                           record_port;
  logic                           table_want;
  logic                           table_grant;
  logic                           copy_want;
  logic                           copy_grant;
  logic                           copy_turn_q;

  logic                           ram_enable;
  logic                           ram_write;
  row_addr_t                      ram_address;
  row_t                           ram_write_data;
  row_t                           ram_read_data;

  assign record_port = pop || pop_q;
  assign table_want  = table_state_q == TableRead || table_state_q == TableWrite;
  assign table_grant = table_want && !record_port && !(copy_turn_q && copy_want);
  assign copy_want   = copy_active_q && (copy_state_q == CopyRead || copy_state_q == CopyWrite);
  assign copy_grant  = copy_want && !record_port && (!table_want || copy_turn_q);

  // A copy access that loses the port to the table bus wins the next free
  // cycle, so neither side waits behind more than one access of the other.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_turn_q <= 1'b0;
    end else if (copy_grant) begin
      copy_turn_q <= 1'b0;
    end else if (table_grant && copy_want) begin
      copy_turn_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Table bus
  // ===========================================================================

  logic      [  CoefAddrW-1:0] table_address_q;
  logic                        table_write_q;
  coef_t                       table_data_q;
  row_t                        table_row_q;
  coef_t                       table_read_q;
  logic      [ClusterIdxW-1:0] table_cluster;
  logic      [     LanesW-1:0] table_lane;
  logic                        table_bank;
  row_addr_t                   table_row;

  assign table_cluster = table_address_q[CoefAddrW-1-:ClusterIdxW];
  assign table_lane = LanesW'(1) << table_address_q[2:0];
  assign table_bank = copy_pending_q[table_cluster] ? bank_q[table_cluster] :
      !bank_q[table_cluster];
  assign table_row = {table_bank, table_address_q[CoefAddrW-1:4], table_address_q[3]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_state_q <= TableIdle;
    end else begin
      unique case (table_state_q)
        TableIdle:  if (table_i.valid) table_state_q <= TableRead;
        TableRead:  if (table_grant) table_state_q <= TableData;
        TableData:  table_state_q <= table_write_q ? TableWrite : TableAnswer;
        TableWrite: if (table_grant) table_state_q <= TableAnswer;
        default:    table_state_q <= TableIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_state_q == TableIdle && table_i.valid) begin
      table_address_q <= table_i.address[CoefAddrW-1:0];
      table_write_q   <= table_i.write;
      table_data_q    <= table_i.write_data[CoefW-1:0];
    end
    if (table_state_q == TableData) begin
      table_read_q <= ram_read_data[table_address_q[2:0]*CoefW+:CoefW];
      for (int lane = 0; lane < LanesW; lane++) begin
        table_row_q[lane*CoefW+:CoefW] <= table_lane[lane] ? table_data_q :
            ram_read_data[lane*CoefW+:CoefW];
      end
    end
  end

  assign table_o.ready     = table_state_q == TableAnswer;
  assign table_o.read_data = table_o.ready ? data_t'(table_read_q) : '0;

  // ===========================================================================
  // Background copy of the new active bank into the new shadow
  // ===========================================================================

  localparam logic [ClusterIdxW-1:0] LastCluster = ClusterIdxW'(NumClusters - 1);

  logic [ClusterIdxW-1:0] copy_next;

  // Waiting copies are taken in turn after the cluster copied last, so a
  // cluster that is committed again cannot keep a higher one waiting. With no
  // copy waiting the turn restarts at cluster 0.
  always_comb begin
    copy_next = copy_cluster_q;
    for (int step = NumClusters; step >= 1; step--) begin
      if (copy_pending_q[copy_cluster_q+ClusterIdxW'(step)]) begin
        copy_next = copy_cluster_q + ClusterIdxW'(step);
      end
    end
  end

  always_comb begin
    copy_done = '0;
    if (copy_grant && copy_state_q == CopyWrite && copy_row_q == '1) begin
      copy_done[copy_cluster_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q  <= 1'b0;
      copy_state_q   <= CopyRead;
      copy_cluster_q <= LastCluster;
      copy_row_q     <= '0;
    end else if (!copy_active_q) begin
      if (copy_pending_q != '0) begin
        copy_active_q  <= 1'b1;
        copy_state_q   <= CopyRead;
        copy_cluster_q <= copy_next;
        copy_row_q     <= '0;
      end else begin
        copy_cluster_q <= LastCluster;
      end
    end else begin
      unique case (copy_state_q)
        CopyRead: if (copy_grant) copy_state_q <= CopyData;
        CopyData: copy_state_q <= CopyWrite;
        default: begin
          if (copy_grant) begin
            copy_state_q <= CopyRead;
            copy_row_q   <= copy_row_q + RowIdxW'(1);
            if (copy_row_q == '1) begin
              copy_active_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_active_q && copy_state_q == CopyData) begin
      copy_data_q <= ram_read_data;
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  always_comb begin
    ram_enable     = 1'b0;
    ram_write      = 1'b0;
    ram_address    = '0;
    ram_write_data = table_row_q;
    if (pop) begin
      ram_enable  = 1'b1;
      ram_address = {bank_q[record_cluster], record_i.core, 1'b0};
    end else if (pop_q) begin
      ram_enable  = 1'b1;
      ram_address = {record_bank_q, record_core_q, 1'b1};
    end else if (table_grant) begin
      ram_enable  = 1'b1;
      ram_write   = table_state_q == TableWrite;
      ram_address = table_row;
    end else if (copy_grant) begin
      ram_enable = 1'b1;
      ram_write = copy_state_q == CopyWrite;
      ram_address = {
        copy_state_q == CopyWrite ? !bank_q[copy_cluster_q] : bank_q[copy_cluster_q],
        copy_cluster_q,
        copy_row_q
      };
      ram_write_data = copy_data_q;
    end
  end

  pmc_ram_sp #(
      .Words(RamWords),
      .Bits (RowBits)
  ) u_ram (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .address_i   (ram_address),
      .write_data_i(ram_write_data),
      .read_data_o (ram_read_data)
  );

  // ===========================================================================
  // MAC lanes and adder tree
  // ===========================================================================

  logic                                    lane_valid_q;
  logic                                    lane_first_q;
  coef_t        [LanesW-1:0]               lane_coef_q;
  event_delta_t [LanesW-1:0]               lane_delta_q;
  logic         [LanesW-1:0][LaneSumW-1:0] lane_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
      lane_first_q <= 1'b0;
    end else begin
      lane_valid_q <= pop_q || second_q;
      lane_first_q <= pop_q;
    end
  end

  // coefficients of a cluster that was never committed count zero
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LanesW; lane++) begin
      lane_coef_q[lane]  <= record_valid_q ? ram_read_data[lane*CoefW+:CoefW] : '0;
      lane_delta_q[lane] <= pop_q ? delta_low_q[lane] : delta_high_q[lane];
    end
  end

  for (genvar lane = 0; lane < LanesW; lane++) begin : g_lane
    pmc_pwe_mac u_mac (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_q),
        .first_i(lane_first_q),
        .coef_i (lane_coef_q[lane]),
        .delta_i(lane_delta_q[lane]),
        .sum_o  (lane_sum[lane])
    );
  end

  logic [PipeDepth-1:0]               stage_valid_q;
  logic [PipeDepth-1:0][CoreIdxW-1:0] stage_core_q;
  logic [PipeDepth-1:0]               stage_parity_q;
  logic [          3:0][  LaneSumW:0] tree1_q;
  logic [          1:0][LaneSumW+1:0] tree2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[PipeDepth-2:0], pop};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_core_q   <= {stage_core_q[PipeDepth-2:0], record_i.core};
    stage_parity_q <= {stage_parity_q[PipeDepth-2:0], record_i.number[0]};
    for (int node = 0; node < 4; node++) begin
      tree1_q[node] <= LaneSumW'(lane_sum[2*node]) + (LaneSumW + 1)'(lane_sum[2*node+1]);
    end
    for (int node = 0; node < 2; node++) begin
      tree2_q[node] <= (LaneSumW + 2)'(tree1_q[2*node]) + (LaneSumW + 2)'(tree1_q[2*node+1]);
    end
  end

  // records are written in cycle s+7 for a record taken in cycle s
  assign energy_write_o.valid  = stage_valid_q[PipeDepth-1];
  assign energy_write_o.core   = stage_core_q[PipeDepth-1];
  assign energy_write_o.parity = stage_parity_q[PipeDepth-1];
  assign energy_write_o.energy = CoreEnergyW'(tree2_q[0]) + CoreEnergyW'(tree2_q[1]);

  // ===========================================================================
  // Checks
  // ===========================================================================

  // bounds of the coefficient RAM section of the specification
  localparam int unsigned TableAnswerMax = 10;
  localparam int unsigned CopyWaitMax = 5;
  localparam int unsigned CommitAnswerMax = 1674;
  localparam int unsigned WaitW = 5;
  localparam int unsigned CommitWaitW = 11;

  typedef logic [WaitW-1:0] wait_t;
  typedef logic [CommitWaitW-1:0] commit_wait_t;

  wait_t                          table_wait_q;
  wait_t                          copy_wait_q;
  commit_wait_t [NumClusters-1:0] commit_wait_q;
  logic         [NumClusters-1:0] commit_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
      copy_wait_q  <= '0;
    end else begin
      if (!table_i.valid || table_o.ready) begin
        table_wait_q <= '0;
      end else if (table_wait_q != '1) begin
        table_wait_q <= table_wait_q + wait_t'(1);
      end
      if (!copy_want || copy_grant) begin
        copy_wait_q <= '0;
      end else if (copy_wait_q != '1) begin
        copy_wait_q <= copy_wait_q + wait_t'(1);
      end
    end
  end

  // A commit applied at boundary b is pending from b+2 and answered by
  // b+CommitAnswerMax, so it is pending for at most CommitAnswerMax-2 cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_wait_q <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        commit_wait_q[c] <= copy_pending_q[c] ? commit_wait_q[c] + commit_wait_t'(1) : '0;
      end
    end
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_commit_late
    assign commit_late[c] = copy_pending_q[c] && commit_wait_q[c] >= commit_wait_t'(CommitAnswerMax - 2);
  end

  `PMC_ASSERT(TableAnsweredInTime, !table_i.valid || table_wait_q <= wait_t'(TableAnswerMax))
  `PMC_ASSERT(CopyGrantedInTime, copy_wait_q <= wait_t'(CopyWaitMax))
  `PMC_ASSERT(CommitAnsweredInTime, commit_late == '0)
  `PMC_ASSERT(TableAddressInRange, !table_i.valid || table_i.address[TableAddrW-1:CoefAddrW] == '0)
  `PMC_ASSERT(
      NoWriteDuringCommit,
      !(table_state_q == TableWrite && (copy_pending_q[table_cluster] || commit_i[table_cluster])))
  `PMC_ASSERT(OnePortUser, $onehot0({pop, pop_q, table_grant, copy_grant}))
  `PMC_ASSERT(NoPopBackToBack, !(pop && pop_q))
  `PMC_ASSERT(PopOnHandshake, pop == (record_valid_i && record_ready_o))
  `PMC_ASSERT_CLK(NoRecordInReset, rst_ni || !record_ready_o, clk_i, 1'b1)
  `PMC_ASSERT(CopyOnlyPending, !copy_active_q || copy_pending_q[copy_cluster_q])
  `PMC_ASSERT_SEQ(TableHeld, table_i.valid && !table_o.ready |=> table_i.valid && $stable(table_i))
  `PMC_COVER(CopyDelayedByRecord, copy_want && record_port)
  `PMC_COVER(TableDelayedByRecord, table_want && record_port)
  `PMC_COVER(TableDelayedByCopy, table_want && copy_grant)
  `PMC_COVER(CopyDelayedByTable, copy_want && table_grant)

  logic unused_table;
  assign unused_table = ^{table_i.address[TableAddrW-1:CoefAddrW], table_i.write_data[DataW-1:CoefW],
                          record_i.number[IntervalNumW-1:1]};

endmodule
