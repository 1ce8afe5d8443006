// =============================================================================
// pmc_reg_global.sv : control, commit tracking and interrupts
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg_global
  import pmc_pkg::*;
  import pmc_reg_pkg::*;
  import pmc_reg_map_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  reg_write_t   write_i,
    input  local_index_t read_index_i,
    output data_t        read_data_o,

    // control
    output logic   enable_o,
    output logic   lock_o,
    output group_t pending_o,

    // commits
    output logic        [ NumDomains-1:0] pst_commit_o,
    input  commit_rsp_t [ NumDomains-1:0] pst_commit_i,
    output logic        [NumClusters-1:0] coef_commit_o,
    input  commit_rsp_t [NumClusters-1:0] coef_commit_i,
    output logic                          leak_commit_o,
    input  commit_rsp_t                   leak_commit_i,
    output logic                          budget_commit_o,
    input  commit_rsp_t                   budget_commit_i,

    // interrupts from the units, bits 0 to 5 unused
    input  logic [NumInterrupts-1:0] event_i,
    output logic                     irq_o
);

  localparam int unsigned NumTblCommits = 2;

  // ===========================================================================
  // Word indices
  // ===========================================================================

  localparam local_index_t IdWord = 6'd0;
  localparam local_index_t CtrlWord = 6'd1;
  localparam local_index_t IntStatusWord = 6'd2;
  localparam local_index_t IntEnableWord = 6'd3;
  localparam local_index_t PstCommitWord = 6'd4;
  localparam local_index_t PstDoneWord = 6'd5;
  localparam local_index_t PstRefusedWord = 6'd6;
  localparam local_index_t PstFailedWord = 6'd7;
  localparam local_index_t CoefCommitWord = 6'd8;
  localparam local_index_t CoefDoneWord = 6'd9;
  localparam local_index_t TblCommitWord = 6'd10;
  localparam local_index_t TblDoneWord = 6'd11;
  localparam local_index_t TblRefusedWord = 6'd12;
  localparam local_index_t TableValidWord = 6'd14;

  // ===========================================================================
  // Writes
  // ===========================================================================

  logic  global_write;
  data_t wdata;

  assign global_write = write_i.valid && write_i.block == BlockGlobal;
  assign wdata        = write_i.data;

  function automatic logic word_write(logic valid, local_index_t index, local_index_t word);
    return valid && index == word;
  endfunction

  logic ctrl_write;
  logic int_status_write;
  logic int_enable_write;
  logic pst_commit_write;
  logic pst_done_write;
  logic pst_refused_write;
  logic pst_failed_write;
  logic coef_commit_write;
  logic coef_done_write;
  logic tbl_commit_write;
  logic tbl_done_write;
  logic tbl_refused_write;

  assign ctrl_write        = word_write(global_write, write_i.index, CtrlWord);
  assign int_status_write  = word_write(global_write, write_i.index, IntStatusWord);
  assign int_enable_write  = word_write(global_write, write_i.index, IntEnableWord);
  assign pst_commit_write  = word_write(global_write, write_i.index, PstCommitWord);
  assign pst_done_write    = word_write(global_write, write_i.index, PstDoneWord);
  assign pst_refused_write = word_write(global_write, write_i.index, PstRefusedWord);
  assign pst_failed_write  = word_write(global_write, write_i.index, PstFailedWord);
  assign coef_commit_write = word_write(global_write, write_i.index, CoefCommitWord);
  assign coef_done_write   = word_write(global_write, write_i.index, CoefDoneWord);
  assign tbl_commit_write  = word_write(global_write, write_i.index, TblCommitWord);
  assign tbl_done_write    = word_write(global_write, write_i.index, TblDoneWord);
  assign tbl_refused_write = word_write(global_write, write_i.index, TblRefusedWord);

  // ===========================================================================
  // Control
  // ===========================================================================

  logic enable_q;
  logic lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      lock_q   <= 1'b0;
    end else if (ctrl_write) begin
      enable_q <= wdata[CtrlEnableBit];
      lock_q   <= lock_q | wdata[CtrlLockBit];
    end
  end

  // ===========================================================================
  // Commit answers
  // ===========================================================================

  logic [NumDomains-1:0]    pst_pending_q;
  logic [NumClusters-1:0]   coef_pending_q;
  logic [NumTblCommits-1:0] tbl_pending_q;

  logic [NumDomains-1:0]    pst_done;
  logic [NumDomains-1:0]    pst_refused;
  logic [NumDomains-1:0]    pst_failed;
  logic [NumClusters-1:0]   coef_done;
  logic [NumClusters-1:0]   coef_answer;
  logic [NumTblCommits-1:0] tbl_done;
  logic [NumTblCommits-1:0] tbl_refused;
  logic [NumTblCommits-1:0] tbl_answer;

  // answers count only while their commit is pending
  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      pst_done[d]    = pst_pending_q[d] && pst_commit_i[d].done;
      pst_refused[d] = pst_pending_q[d] && pst_commit_i[d].refused;
      pst_failed[d]  = pst_pending_q[d] && pst_commit_i[d].failed;
    end
    for (int c = 0; c < NumClusters; c++) begin
      coef_done[c]   = coef_pending_q[c] && coef_commit_i[c].done;
      coef_answer[c] = coef_pending_q[c] && |coef_commit_i[c];
    end
    tbl_done[TblLeakBit]      = tbl_pending_q[TblLeakBit] && leak_commit_i.done;
    tbl_done[TblBudgetBit]    = tbl_pending_q[TblBudgetBit] && budget_commit_i.done;
    tbl_refused[TblLeakBit]   = 1'b0;
    tbl_refused[TblBudgetBit] = tbl_pending_q[TblBudgetBit] && budget_commit_i.refused;
    tbl_answer[TblLeakBit]    = tbl_pending_q[TblLeakBit] && |leak_commit_i;
    tbl_answer[TblBudgetBit]  = tbl_pending_q[TblBudgetBit] && |budget_commit_i;
  end

  // ===========================================================================
  // Pending bits
  // ===========================================================================

  // A pending bit ignores commit writes, so a write meeting the answer is
  // dropped and the answer completes the commit.
  function automatic logic [31:0] next_pending(logic [31:0] pending, logic [31:0] answer,
                                               logic [31:0] request);
    return (pending & ~answer) | (~pending & request);
  endfunction

  logic [NumDomains-1:0]    pst_answer;
  logic [NumDomains-1:0]    pst_request;
  logic [NumClusters-1:0]   coef_request;
  logic [NumTblCommits-1:0] tbl_request;

  assign pst_answer   = pst_done | pst_refused | pst_failed;
  assign pst_request  = pst_commit_write ? wdata[NumDomains-1:0] : '0;
  assign coef_request = coef_commit_write ? wdata[NumClusters-1:0] : '0;
  assign tbl_request  = tbl_commit_write ? wdata[NumTblCommits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pst_pending_q  <= '0;
      coef_pending_q <= '0;
      tbl_pending_q  <= '0;
    end else begin
      pst_pending_q <= NumDomains'(next_pending(
          32'(pst_pending_q), 32'(pst_answer), 32'(pst_request)
      ));
      coef_pending_q <= NumClusters'(next_pending(
          32'(coef_pending_q), 32'(coef_answer), 32'(coef_request)
      ));
      tbl_pending_q <= NumTblCommits'(next_pending(
          32'(tbl_pending_q), 32'(tbl_answer), 32'(tbl_request)
      ));
    end
  end

  // ===========================================================================
  // Sticky commit status
  // ===========================================================================

  // a hardware set wins over a clear in the same cycle
  function automatic logic [31:0] next_sticky(logic [31:0] status, logic clear_write,
                                              logic [31:0] clear, logic [31:0] set);
    return (status & ~(clear_write ? clear : '0)) | set;
  endfunction

  logic [   NumDomains-1:0] pst_done_q;
  logic [   NumDomains-1:0] pst_refused_q;
  logic [   NumDomains-1:0] pst_failed_q;
  logic [  NumClusters-1:0] coef_done_q;
  logic [NumTblCommits-1:0] tbl_done_q;
  logic                     budget_refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pst_done_q       <= '0;
      pst_refused_q    <= '0;
      pst_failed_q     <= '0;
      coef_done_q      <= '0;
      tbl_done_q       <= '0;
      budget_refused_q <= 1'b0;
    end else begin
      pst_done_q <= NumDomains'(next_sticky(32'(pst_done_q), pst_done_write, wdata, 32'(pst_done)));
      pst_refused_q <= NumDomains'(next_sticky(
          32'(pst_refused_q), pst_refused_write, wdata, 32'(pst_refused)
      ));
      pst_failed_q <= NumDomains'(next_sticky(
          32'(pst_failed_q), pst_failed_write, wdata, 32'(pst_failed)
      ));
      coef_done_q <= NumClusters'(next_sticky(
          32'(coef_done_q), coef_done_write, wdata, 32'(coef_done)
      ));
      tbl_done_q <= NumTblCommits'(next_sticky(
          32'(tbl_done_q), tbl_done_write, wdata, 32'(tbl_done)
      ));
      budget_refused_q <= (budget_refused_q && !(tbl_refused_write && wdata[TblBudgetBit])) ||
                          tbl_refused[TblBudgetBit];
    end
  end

  // ===========================================================================
  // Table valid
  // ===========================================================================

  logic [ValidBudgetBit:0] table_valid_q;
  logic [ValidBudgetBit:0] table_valid_set;

  always_comb begin
    table_valid_set                            = '0;
    table_valid_set[ValidPstLsb+:NumDomains]   = pst_done;
    table_valid_set[ValidCoefLsb+:NumClusters] = coef_done;
    table_valid_set[ValidLeakBit]              = tbl_done[TblLeakBit];
    table_valid_set[ValidBudgetBit]            = tbl_done[TblBudgetBit];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
    end else begin
      table_valid_q <= table_valid_q | table_valid_set;
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [NumInterrupts-1:0] int_set;
  logic [NumInterrupts-1:0] int_status_q;
  logic [NumInterrupts-1:0] int_enable_q;
  logic                     irq_q;

  always_comb begin
    int_set                = event_i;
    int_set[IntPstDone]    = |pst_done;
    int_set[IntPstRefused] = |pst_refused;
    int_set[IntPstFailed]  = |pst_failed;
    int_set[IntCoefDone]   = |coef_done;
    int_set[IntTblDone]    = |tbl_done;
    int_set[IntTblRefused] = |tbl_refused;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= NumInterrupts'(next_sticky(
          32'(int_status_q), int_status_write, wdata, 32'(int_set)
      ));
      if (int_enable_write) int_enable_q <= wdata[NumInterrupts-1:0];
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign enable_o        = enable_q;
  assign lock_o          = lock_q;
  assign pst_commit_o    = pst_pending_q;
  assign coef_commit_o   = coef_pending_q;
  assign leak_commit_o   = tbl_pending_q[TblLeakBit];
  assign budget_commit_o = tbl_pending_q[TblBudgetBit];
  assign irq_o           = irq_q;

  always_comb begin
    pending_o                            = '0;
    pending_o[GroupPstLsb+:NumDomains]   = pst_pending_q;
    pending_o[GroupCoefLsb+:NumClusters] = coef_pending_q;
    pending_o[GroupLeak]                 = tbl_pending_q[TblLeakBit];
    pending_o[GroupBudget]               = tbl_pending_q[TblBudgetBit];
  end

  // ===========================================================================
  // Read data, first mux level
  // ===========================================================================

  always_comb begin
    read_data_o = '0;
    unique case (read_index_i)
      IdWord: read_data_o = GlbIdValue;
      CtrlWord: begin
        read_data_o[CtrlEnableBit] = enable_q;
        read_data_o[CtrlLockBit]   = lock_q;
      end
      IntStatusWord:  read_data_o = DataW'(int_status_q);
      IntEnableWord:  read_data_o = DataW'(int_enable_q);
      PstCommitWord:  read_data_o = DataW'(pst_pending_q);
      PstDoneWord:    read_data_o = DataW'(pst_done_q);
      PstRefusedWord: read_data_o = DataW'(pst_refused_q);
      PstFailedWord:  read_data_o = DataW'(pst_failed_q);
      CoefCommitWord: read_data_o = DataW'(coef_pending_q);
      CoefDoneWord:   read_data_o = DataW'(coef_done_q);
      TblCommitWord:  read_data_o = DataW'(tbl_pending_q);
      TblDoneWord:    read_data_o = DataW'(tbl_done_q);
      TblRefusedWord: read_data_o[TblBudgetBit] = budget_refused_q;
      TableValidWord: read_data_o = DataW'(table_valid_q);
      default: ;
    endcase
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar d = 0; d < NumDomains; d++) begin : g_pst_check
    `PMC_ASSERT(PstAnswerPending, !(|pst_commit_i[d]) || pst_pending_q[d])
    `PMC_ASSERT(PstAnswerOneHot, $onehot0(pst_commit_i[d]))
  end

  for (genvar c = 0; c < NumClusters; c++) begin : g_coef_check
    `PMC_ASSERT(CoefAnswerPending, !(|coef_commit_i[c]) || coef_pending_q[c])
    `PMC_ASSERT(CoefAnswerOneHot, $onehot0(coef_commit_i[c]))
  end

  `PMC_ASSERT(LeakAnswerPending, !(|leak_commit_i) || tbl_pending_q[TblLeakBit])
  `PMC_ASSERT(LeakAnswerOneHot, $onehot0(leak_commit_i))
  `PMC_ASSERT(BudgetAnswerPending, !(|budget_commit_i) || tbl_pending_q[TblBudgetBit])
  `PMC_ASSERT(BudgetAnswerOneHot, $onehot0(budget_commit_i))
  `PMC_ASSERT(EventsAboveCommits, event_i[IntTblRefused:IntPstDone] == '0)
  `PMC_ASSERT_SEQ(LockSticky, lock_q |=> lock_q)
  `PMC_ASSERT_SEQ(ValidSticky, 1'b1 |=> (table_valid_q & $past(table_valid_q)) == $past
                               (table_valid_q))

endmodule
