// =============================================================================
// pmc_reg.sv : APB4 register block, table bus and commits
// =============================================================================

`include "pmc_assert.svh"

module pmc_reg
  import pmc_pkg::*;
  import pmc_reg_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic [pmc_reg_pkg::AddrW-1:0] paddr_i,
    input  logic                          pwrite_i,
    input  logic [                  31:0] pwdata_i,
    input  logic [                   3:0] pstrb_i,
    input  logic [                   2:0] pprot_i,
    output logic                          pready_o,
    output logic [                  31:0] prdata_o,
    output logic                          pslverr_o,
    output logic                          irq_o,

    // configuration
    output logic     enable_o,
    output cfg_pwe_t cfg_pwe_o,
    output cfg_tsn_t cfg_tsn_o,
    output cfg_lim_t cfg_lim_o,
    output cfg_seq_t cfg_seq_o,
    output cfg_cpm_t cfg_cpm_o,
    output cfg_drp_t cfg_drp_o,
    output cfg_ddt_t cfg_ddt_o,
    output cfg_vtr_t cfg_vtr_o,
    output cfg_ldo_t cfg_ldo_o,
    output pmc_sbx_pkg::sbx_cfg_t cfg_sbx_o,

    // flop tables and commits
    output leak_table_t                     leak_table_o,
    output logic                            leak_commit_o,
    input  commit_rsp_t                     leak_commit_i,
    output budget_table_t                   budget_table_o,
    output logic                            budget_commit_o,
    input  commit_rsp_t                     budget_commit_i,
    output logic          [ NumDomains-1:0] pst_commit_o,
    input  commit_rsp_t   [ NumDomains-1:0] pst_commit_i,
    output logic          [NumClusters-1:0] coef_commit_o,
    input  commit_rsp_t   [NumClusters-1:0] coef_commit_i,

    // table bus
    output table_req_t coef_table_o,
    input  table_rsp_t coef_table_i,
    output table_req_t pst_table_o,
    input  table_rsp_t pst_table_i,
    output table_req_t cal_table_o,
    input  table_rsp_t cal_table_i,
    output table_req_t offset_table_o,
    input  table_rsp_t offset_table_i,

    // clear pulses
    output logic                    evt_clear_o,
    output logic                    tsn_clear_o,
    output logic                    seq_clear_o,
    output logic [3*NumDomains-1:0] seq_error_clear_o,
    output logic                    cpm_min_clear_o,
    output logic                    snapshot_o,
    output logic [ NumClusters-1:0] ddt_clear_o,
    output logic [ NumClusters-1:0] vtr_clear_o,
    output logic [    NumCores-1:0] ldo_fault_clear_o,
    output logic [ NumClusters-1:0] ldo_clear_o,

    // unit status
    input evt_status_t evt_status_i,
    input pwe_status_t pwe_status_i,
    input estimate_t   estimate_i,
    input thermal_t    thermal_i,
    input tsn_status_t tsn_status_i,
    input lim_status_t lim_status_i,
    input bud_status_t bud_status_i,
    input grants_t     grants_i,
    input seq_status_t seq_status_i,
    input acc_status_t acc_status_i,
    input cpm_status_t cpm_status_i,
    input drp_status_t drp_status_i,
    input ddt_status_t ddt_status_i,
    input seq_trim_t   [NumClusters-1:0] seq_trim_i,
    input vtr_status_t vtr_status_i,
    input ldo_status_t ldo_status_i,
    input logic        [NumClusters-1:0] ldo_bypass_i,
    input pmc_sbx_pkg::sbx_status_t sbx_status_i
);

  localparam logic [3:0] FullStrobe = 4'b1111;
  localparam int unsigned WaitW = 7;
  localparam int unsigned BlockSelectW = $clog2(NumLocalBlocks);

  // write-only and clear words
  localparam local_index_t SnapshotWord = 6'd13;
  localparam local_index_t EvtClearWord = 6'd8;
  localparam local_index_t TsnClearWord = 6'd6;
  localparam local_index_t SeqErrorWord = 6'd15;
  localparam local_index_t SeqClearWord = 6'd17;
  localparam local_index_t CpmClearWord = 6'd8;
  localparam local_index_t DdtClearWord = 6'd40;
  localparam local_index_t VtrClearWord = 6'd0;

  // DDT_DETECT words, 8 to 15
  localparam int unsigned  DdtWordSelectLsb = 3;
  localparam logic [2:0]   DdtDetectSelect  = 3'd1;

  // trimming words: register in index bits [5:3], cluster in [2:0]
  localparam int unsigned  VtrWordSelectLsb = 3;
  localparam logic [2:0]   VtrLimitSelect   = 3'd1;
  localparam logic [2:0]   VtrTargetSelect  = 3'd2;
  localparam logic [2:0]   VtrWindowSelect  = 3'd3;

  // ===========================================================================
  // Decode
  // ===========================================================================

  decode_t decode;
  block_e  read_block;
  logic    lock;
  group_t  pending;

  pmc_reg_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .paddr_i     (paddr_i),
      .decode_o    (decode),
      .read_block_o(read_block)
  );

  logic access_error;
  logic capture;
  logic read_capture;
  logic busy_q;
  logic detect_refused;
  logic vtr_refused;
  logic ldo_refused;
  logic sbx_refused;

  assign capture = psel_i && !busy_q;

  // DDT_DETECT takes only a legal window and rise
  logic [   WindowW-1:0] detect_window;
  logic [  HintSumW-1:0] detect_rise;

  assign detect_window  = pwdata_i[pmc_reg_pkg::DdtWindowLsb+:WindowW];
  assign detect_rise    = pwdata_i[pmc_reg_pkg::DdtRiseLsb+:HintSumW];
  assign detect_refused = decode.block == BlockDdt &&
                          decode.local_index[DdtWordSelectLsb+:3] == DdtDetectSelect &&
                          (detect_window < WindowW'(pmc_reg_pkg::DdtWindowMin) ||
                           detect_window > WindowW'(pmc_reg_pkg::DdtWindowMax) ||
                           detect_rise < HintSumW'(pmc_reg_pkg::DdtRiseMin) ||
                           detect_rise > HintSumW'(pmc_reg_pkg::DdtRiseMax));

  // ===========================================================================
  // Trimming write checks
  // ===========================================================================

  // VTR_LIMIT[c] takes a write only while the cluster's trimming is off and
  // the sequencer reports its rail at the untrimmed minimum. Both are sampled
  // here, in the capture cycle, like the lock. ENABLE cannot change before the
  // write lands because only an APB write changes it, and with ENABLE low the
  // sequencer holds the trim at zero.
  logic [ClusterIdxW-1:0] vtr_cluster;
  logic [            2:0] vtr_select;
  logic                   limit_refused;
  logic                   target_refused;
  logic                   window_refused;
  mon_code_t              target_lower;
  mon_code_t              target_upper;
  logic [TrimWindowW-1:0] window_length;
  trim_t                  window_backoff;

  assign vtr_cluster    = decode.local_index[ClusterIdxW-1:0];
  assign vtr_select     = decode.local_index[VtrWordSelectLsb+:3];
  assign target_lower   = pwdata_i[pmc_reg_pkg::VtrLowerLsb+:MonCodeW];
  assign target_upper   = pwdata_i[pmc_reg_pkg::VtrUpperLsb+:MonCodeW];
  assign window_length  = pwdata_i[pmc_reg_pkg::VtrWindowLsb+:TrimWindowW];
  assign window_backoff = pwdata_i[pmc_reg_pkg::VtrBackoffLsb+:TrimW];

  assign limit_refused  = vtr_select == VtrLimitSelect &&
                          (cfg_vtr_o.cluster[vtr_cluster].enable ||
                           !seq_trim_i[vtr_cluster].untrimmed);
  assign target_refused = vtr_select == VtrTargetSelect && target_lower > target_upper;
  assign window_refused = vtr_select == VtrWindowSelect &&
                          (window_length < TrimWindowW'(pmc_reg_pkg::VtrWindowMin) ||
                           window_length > TrimWindowW'(pmc_reg_pkg::VtrWindowMax) ||
                           window_backoff < TrimW'(pmc_reg_pkg::VtrBackoffMin));
  assign vtr_refused    = decode.block == BlockVtr &&
                          (limit_refused || target_refused || window_refused);

  // ===========================================================================
  // LDO write checks
  // ===========================================================================

  // LDO_LIMIT[c] takes a write only while the cluster's LDO control is off
  // and pmc_ldo reports every core of the cluster in bypass, both sampled in
  // the capture cycle. With ENABLE low a core can only ramp toward bypass, so
  // both still hold when the write lands.
  logic [ ClusterIdxW-1:0] ldo_cluster;
  logic [             2:0] ldo_select;
  logic                    ldo_limit_refused;
  logic                    ldo_target_refused;
  logic                    ldo_loop_refused;
  logic                    ldo_boost_refused;
  mon_code_t               ldo_lower;
  mon_code_t               ldo_upper;
  logic [  LdoCoarseW-1:0] ldo_coarse;
  legs_t                   ldo_ramp;
  logic [BoostWindowW-1:0] ldo_boost_window;
  hint_t                   ldo_boost_threshold;

  assign ldo_cluster = decode.local_index[ClusterIdxW-1:0];
  assign ldo_select  = decode.local_index[LdoWordSelectLsb+:3];
  assign ldo_lower   = pwdata_i[pmc_reg_pkg::LdoLowerLsb+:MonCodeW];
  assign ldo_upper   = pwdata_i[pmc_reg_pkg::LdoUpperLsb+:MonCodeW];
  assign ldo_coarse  = pwdata_i[pmc_reg_pkg::LdoCoarseLsb+:LdoCoarseW];
  assign ldo_ramp    = pwdata_i[pmc_reg_pkg::LdoRampLsb+:LegW];

  assign ldo_boost_window    = pwdata_i[pmc_reg_pkg::LdoBoostWindowLsb+:BoostWindowW];
  assign ldo_boost_threshold = pwdata_i[pmc_reg_pkg::LdoBoostThresholdLsb+:HintW];

  assign ldo_limit_refused  = ldo_select == LdoLimitSelect &&
                              (cfg_ldo_o.cluster[ldo_cluster].enable || !ldo_bypass_i[ldo_cluster]);
  assign ldo_target_refused = ldo_select == LdoTargetSelect && ldo_lower > ldo_upper;
  assign ldo_loop_refused   = ldo_select == LdoLoopSelect &&
                              (ldo_coarse < LdoCoarseW'(pmc_reg_pkg::LdoCoarseMin) ||
                               ldo_ramp < LegW'(pmc_reg_pkg::LdoRampMin));
  assign ldo_boost_refused  = ldo_select == LdoBoostSelect &&
                              (ldo_boost_window < BoostWindowW'(pmc_reg_pkg::LdoBoostWindowMin) ||
                               ldo_boost_window > BoostWindowW'(pmc_reg_pkg::LdoBoostWindowMax) ||
                               ldo_boost_threshold < HintW'(pmc_reg_pkg::LdoBoostThresholdMin));
  assign ldo_refused        = decode.block == BlockLdo &&
                              (ldo_limit_refused || ldo_target_refused || ldo_loop_refused ||
                               ldo_boost_refused);

  // Lock and pending are sampled here, in the capture cycle. Only an APB
  // write can set either, so they cannot rise before this access ends.
  assign access_error = !decode.mapped ||
                        (pwrite_i && (decode.read_only ||
                                      pstrb_i != FullStrobe ||
                                      (decode.lockable && lock) ||
                                      detect_refused ||
                                      vtr_refused ||
                                      ldo_refused ||
                                      sbx_refused ||
                                      |(decode.group & pending)));

  // A register read takes one wait state. The setup cycle registers the
  // decoded block, word and LDO page; the first access cycle drives the read
  // multiplexer from those flops into prdata_q, and PREADY rises in the
  // second access cycle. Writes, refusals and table accesses keep their
  // timing.
  assign read_capture = capture && !pwrite_i && !access_error && !decode.table_access;

  // ===========================================================================
  // Read mux, second level
  // ===========================================================================

  // decoded read address, held from the setup cycle
  logic         read_q;
  block_e       read_block_q;
  local_index_t read_index_q;
  logic [1:0]   ldo_page_q;
  logic         sbx_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_block_q <= BlockNone;
      read_index_q <= '0;
      ldo_page_q   <= '0;
      sbx_page_q   <= 1'b0;
    end else begin
      read_q <= read_capture;
      if (read_capture) begin
        read_block_q <= read_block;
        read_index_q <= decode.local_index;
        ldo_page_q   <= paddr_i[15:10] == LdoPagesAddress ? paddr_i[9:8] : 2'b00;
        sbx_page_q   <= decode.block == BlockSbx;
      end
    end
  end

  block_data_t cfg_read;
  block_data_t status_read;
  data_t       global_read;
  block_data_t block_read;
  data_t       block_select_read;

  always_comb begin
    block_read              = cfg_read | status_read;
    block_read[BlockGlobal] = block_read[BlockGlobal] | global_read;
    block_select_read       = '0;
    if (read_block_q < block_e'(NumLocalBlocks)) begin
      block_select_read = block_read[read_block_q[BlockSelectW-1:0]];
    end
  end

  // The LDO pages do not go through the block decode. Their page is held
  // from paddr_i[9:8] in ldo_page_q, and the result joins the other read
  // data only at the prdata_q input. Every other page holds page zero here
  // and reads zero, and block_select_read is zero on the LDO pages
  // (VTR_CLEAR on page 0x0D is write-only).
  ldo_page_data_t cfg_ldo_read;
  ldo_page_data_t status_ldo_read;
  ldo_page_data_t ldo_page_read;
  data_t          ldo_read;

  always_comb begin
    ldo_page_read = cfg_ldo_read | status_ldo_read;
    ldo_read      = '0;
    if (ldo_page_q != 2'b00) begin
      ldo_read = ldo_page_read[ldo_page_q-2'd1];
    end
  end

  // the exchange page joins at the same point
  data_t sbx_page_read;
  data_t sbx_read;

  assign sbx_read = sbx_page_q ? sbx_page_read : '0;

  // ===========================================================================
  // Access state
  // ===========================================================================

  logic                          pready_q;
  logic                          pslverr_q;
  data_t                         prdata_q;
  logic                          write_q;
  logic                          local_q;
  block_e                        block_q;
  local_index_t                  index_q;
  data_t                         wdata_q;

  logic                          table_valid_q;
  logic         [TableAddrW-1:0] table_address_q;

  logic                          table_ready;
  data_t                         table_read_data;

  always_comb begin
    table_ready     = 1'b0;
    table_read_data = '0;
    unique case (block_q)
      BlockCoef: begin
        table_ready     = coef_table_i.ready;
        table_read_data = coef_table_i.read_data;
      end
      BlockPst: begin
        table_ready     = pst_table_i.ready;
        table_read_data = pst_table_i.read_data;
      end
      BlockCal: begin
        table_ready     = cal_table_i.ready;
        table_read_data = cal_table_i.read_data;
      end
      BlockOffset: begin
        table_ready     = offset_table_i.ready;
        table_read_data = offset_table_i.read_data;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      write_q         <= 1'b0;
      local_q         <= 1'b0;
      block_q         <= BlockNone;
      index_q         <= '0;
      wdata_q         <= '0;
      table_valid_q   <= 1'b0;
      table_address_q <= '0;
    end else begin
      if (capture) begin
        busy_q          <= 1'b1;
        write_q         <= pwrite_i;
        block_q         <= decode.block;
        index_q         <= decode.local_index;
        wdata_q         <= pwdata_i;
        table_address_q <= decode.table_index;
        if (read_capture) begin
          // register read: PREADY two cycles later
          local_q <= 1'b1;
        end else if (access_error || !decode.table_access) begin
          local_q   <= !access_error;
          pready_q  <= 1'b1;
          pslverr_q <= access_error;
        end else begin
          local_q       <= 1'b0;
          table_valid_q <= 1'b1;
        end
      end

      // register read, first access cycle: data from the held address
      if (read_q) begin
        pready_q <= 1'b1;
        prdata_q <= block_select_read | ldo_read | sbx_read;
      end

      // table answer, completes one cycle later
      if (table_valid_q && table_ready) begin
        table_valid_q <= 1'b0;
        pready_q      <= 1'b1;
        prdata_q      <= write_q ? '0 : table_read_data;
      end

      if (pready_q) begin
        busy_q    <= 1'b0;
        pready_q  <= 1'b0;
        pslverr_q <= 1'b0;
        prdata_q  <= '0;
        local_q   <= 1'b0;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // ===========================================================================
  // Table bus
  // ===========================================================================

  table_req_t table_req;

  assign table_req.valid      = 1'b0;
  assign table_req.write      = write_q;
  assign table_req.address    = table_address_q;
  assign table_req.write_data = wdata_q;

  always_comb begin
    coef_table_o         = table_req;
    pst_table_o          = table_req;
    cal_table_o          = table_req;
    offset_table_o       = table_req;
    coef_table_o.valid   = table_valid_q && block_q == BlockCoef;
    pst_table_o.valid    = table_valid_q && block_q == BlockPst;
    cal_table_o.valid    = table_valid_q && block_q == BlockCal;
    offset_table_o.valid = table_valid_q && block_q == BlockOffset;
  end

  // ===========================================================================
  // Local writes
  // ===========================================================================

  reg_write_t reg_write;

  assign reg_write.valid = pready_q && write_q && local_q;
  assign reg_write.block = block_q;
  assign reg_write.index = index_q;
  assign reg_write.data  = wdata_q;

  // ===========================================================================
  // Clear pulses
  // ===========================================================================

  // Registered at capture so that each pulse is high in the completion
  // cycle, the same edge at which register writes land.
  logic                    write_ok;
  logic                    pulse_bit;

  logic                    evt_clear_q;
  logic                    tsn_clear_q;
  logic                    seq_clear_q;
  logic [3*NumDomains-1:0] seq_error_clear_q;
  logic                    cpm_min_clear_q;
  logic                    snapshot_q;
  logic [ NumClusters-1:0] ddt_clear_q;
  logic [ NumClusters-1:0] vtr_clear_q;
  logic [    NumCores-1:0] ldo_fault_clear_q;
  logic [ NumClusters-1:0] ldo_clear_q;
  logic                    ldo_fault_write;
  logic                    sbx_clear_q;
  logic                    sbx_board_refused_q;

  function automatic logic hits(block_e decoded, local_index_t index, block_e block,
                                local_index_t word);
    return decoded == block && index == word;
  endfunction

  assign write_ok  = capture && pwrite_i && !access_error;
  assign pulse_bit = pwdata_i[0];

  assign ldo_fault_write = write_ok && decode.block == BlockLdo && ldo_select == LdoFaultSelect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_clear_q       <= 1'b0;
      tsn_clear_q       <= 1'b0;
      seq_clear_q       <= 1'b0;
      seq_error_clear_q <= '0;
      cpm_min_clear_q   <= 1'b0;
      snapshot_q        <= 1'b0;
      ddt_clear_q       <= '0;
      vtr_clear_q       <= '0;
      ldo_fault_clear_q <= '0;
      ldo_clear_q       <= '0;
      sbx_clear_q       <= 1'b0;
      sbx_board_refused_q <= 1'b0;
    end else begin
      evt_clear_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockEvt, EvtClearWord
      );
      tsn_clear_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockTsn, TsnClearWord
      );
      seq_clear_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockSeq, SeqClearWord
      );
      cpm_min_clear_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockCpm, CpmClearWord
      );
      snapshot_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockGlobal, SnapshotWord
      );
      seq_error_clear_q <= write_ok && hits(
          decode.block, decode.local_index, BlockSeq, SeqErrorWord
      ) ? pwdata_i[3*NumDomains-1:0] : '0;
      ddt_clear_q <= write_ok && hits(
          decode.block, decode.local_index, BlockDdt, DdtClearWord
      ) ? pwdata_i[NumClusters-1:0] : '0;
      vtr_clear_q <= write_ok && hits(
          decode.block, decode.local_index, BlockVtrClear, VtrClearWord
      ) ? pwdata_i[NumClusters-1:0] : '0;
      ldo_clear_q <= write_ok && hits(
          decode.block, decode.local_index, BlockLdo, LdoClearWord
      ) ? pwdata_i[NumClusters-1:0] : '0;
      sbx_clear_q <= write_ok && pulse_bit && hits(
          decode.block, decode.local_index, BlockSbx, SbxClearWord
      );

      // every refused SBX_BOARD write is an interrupt event, lock included
      sbx_board_refused_q <= capture && pwrite_i && access_error && hits(
          decode.block, decode.local_index, BlockSbx, SbxBoardWord
      );

      // a write of 1 to bit j of LDO_FAULT[c] clears core 8c + j
      for (int c = 0; c < NumClusters; c++) begin
        ldo_fault_clear_q[c*CoresPerCluster+:CoresPerCluster] <=
            ldo_fault_write && ldo_cluster == ClusterIdxW'(c) ? pwdata_i[CoresPerCluster-1:0] : '0;
      end
    end
  end

  assign evt_clear_o       = evt_clear_q;
  assign tsn_clear_o       = tsn_clear_q;
  assign seq_clear_o       = seq_clear_q;
  assign seq_error_clear_o = seq_error_clear_q;
  assign cpm_min_clear_o   = cpm_min_clear_q;
  assign snapshot_o        = snapshot_q;
  assign ddt_clear_o       = ddt_clear_q;
  assign vtr_clear_o       = vtr_clear_q;
  assign ldo_fault_clear_o = ldo_fault_clear_q;
  assign ldo_clear_o       = ldo_clear_q;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  pmc_reg_cfg u_cfg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (reg_write),
      .read_index_i  (read_index_q),
      .read_data_o   (cfg_read),
      .cfg_pwe_o     (cfg_pwe_o),
      .cfg_tsn_o     (cfg_tsn_o),
      .cfg_lim_o     (cfg_lim_o),
      .cfg_seq_o     (cfg_seq_o),
      .cfg_cpm_o     (cfg_cpm_o),
      .cfg_drp_o     (cfg_drp_o),
      .cfg_ddt_o     (cfg_ddt_o),
      .cfg_vtr_o     (cfg_vtr_o),
      .cfg_ldo_o     (cfg_ldo_o),
      .ldo_read_o    (cfg_ldo_read),
      .leak_table_o  (leak_table_o),
      .budget_table_o(budget_table_o)
  );

  // ===========================================================================
  // Exchange registers
  // ===========================================================================

  logic sbx_check;

  pmc_reg_sbx u_sbx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .check_index_i(decode.local_index),
      .check_data_i (pwdata_i),
      .refused_o    (sbx_check),
      .write_i      (reg_write),
      .read_index_i (read_index_q),
      .read_data_o  (sbx_page_read),
      .clear_i      (sbx_clear_q),
      .cfg_o        (cfg_sbx_o),
      .status_i     (sbx_status_i)
  );

  assign sbx_refused = decode.block == BlockSbx && sbx_check;

  // ===========================================================================
  // Control, commits and interrupts
  // ===========================================================================

  logic [pmc_reg_pkg::NumInterrupts-1:0] unit_events;

  always_comb begin
    unit_events                              = '0;
    unit_events[pmc_reg_pkg::IntTlmError]    = evt_status_i.error_event;
    unit_events[pmc_reg_pkg::IntTlmGap]      = evt_status_i.gap_event;
    unit_events[pmc_reg_pkg::IntTlmStale]    = evt_status_i.stale_event;
    unit_events[pmc_reg_pkg::IntSensorError] = tsn_status_i.bad_index_event;
    unit_events[pmc_reg_pkg::IntVrTimeout]   = seq_status_i.timeout_event;
    unit_events[pmc_reg_pkg::IntVrBadAck]    = seq_status_i.bad_ack_event;
    unit_events[pmc_reg_pkg::IntDivTimeout]  = seq_status_i.div_timeout_event;
    unit_events[pmc_reg_pkg::IntCritTrip]    = tsn_status_i.critical_event;
    unit_events[pmc_reg_pkg::IntHotChange]   = tsn_status_i.hot_event;
    unit_events[pmc_reg_pkg::IntDroop]       = drp_status_i.droop_event;
    unit_events[pmc_reg_pkg::IntAlert]       = lim_status_i.alert_event;
    unit_events[pmc_reg_pkg::IntFloorBind]   = lim_status_i.floor_event;
    unit_events[pmc_reg_pkg::IntLdoFault]    = ldo_status_i.fault_event;
    unit_events[pmc_reg_pkg::IntSbxLease]    = sbx_status_i.lease_event;
    unit_events[pmc_reg_pkg::IntSbxDrop]     = sbx_status_i.drop_event;
    unit_events[pmc_reg_pkg::IntSbxBoardRefused] = sbx_board_refused_q;
  end

  pmc_reg_global u_global (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (reg_write),
      .read_index_i   (read_index_q),
      .read_data_o    (global_read),
      .enable_o       (enable_o),
      .lock_o         (lock),
      .pending_o      (pending),
      .pst_commit_o   (pst_commit_o),
      .pst_commit_i   (pst_commit_i),
      .coef_commit_o  (coef_commit_o),
      .coef_commit_i  (coef_commit_i),
      .leak_commit_o  (leak_commit_o),
      .leak_commit_i  (leak_commit_i),
      .budget_commit_o(budget_commit_o),
      .budget_commit_i(budget_commit_i),
      .event_i        (unit_events),
      .irq_o          (irq_o)
  );

  // ===========================================================================
  // Unit status
  // ===========================================================================

  pmc_reg_status u_status (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_index_i(read_index_q),
      .read_data_o (status_read),
      .evt_status_i(evt_status_i),
      .pwe_status_i(pwe_status_i),
      .estimate_i  (estimate_i),
      .thermal_i   (thermal_i),
      .tsn_status_i(tsn_status_i),
      .lim_status_i(lim_status_i),
      .bud_status_i(bud_status_i),
      .grants_i    (grants_i),
      .seq_status_i(seq_status_i),
      .acc_status_i(acc_status_i),
      .cpm_status_i(cpm_status_i),
      .drp_status_i(drp_status_i),
      .ddt_status_i(ddt_status_i),
      .seq_trim_i  (seq_trim_i),
      .vtr_status_i(vtr_status_i),
      .ldo_status_i(ldo_status_i),
      .ldo_read_o  (status_ldo_read)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [WaitW-1:0] table_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
    end else if (!table_valid_q) begin
      table_wait_q <= '0;
    end else if (table_wait_q != '1) begin
      table_wait_q <= table_wait_q + 1'b1;
    end
  end

  // pprot is accepted and ignored
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // BACKOFF has no upper check, because its maximum fills the field
  `PMC_ASSERT_INIT(BackoffMaxFillsField, pmc_reg_pkg::VtrBackoffMax == (1 << TrimW) - 1)

  `PMC_ASSERT(ApbAccessHeld, !pready_q || (psel_i && penable_i))
  `PMC_ASSERT_SEQ(ReadyOneCycle, pready_q |=> !pready_q)
  `PMC_ASSERT(ReadyOnlyWhenBusy, !pready_q || busy_q)
  `PMC_ASSERT(ErrorWithReady, !pslverr_q || pready_q)
  `PMC_ASSERT(TableWaitBound, !table_valid_q || table_wait_q < WaitW'(pmc_reg_pkg::TableWaitMax))
  `PMC_ASSERT(TableOneRequest, $onehot0({coef_table_o.valid, pst_table_o.valid, cal_table_o.valid,
                                         offset_table_o.valid}))
  `PMC_ASSERT(CoefReadyWithValid, !coef_table_i.ready || coef_table_o.valid)
  `PMC_ASSERT(PstReadyWithValid, !pst_table_i.ready || pst_table_o.valid)
  `PMC_ASSERT(CalReadyWithValid, !cal_table_i.ready || cal_table_o.valid)
  `PMC_ASSERT(OffsetReadyWithValid, !offset_table_i.ready || offset_table_o.valid)
  `PMC_ASSERT_SEQ(TableRequestStable, table_valid_q && !table_ready |=> table_valid_q && $stable
                                      (table_req))
  `PMC_ASSERT(TableNotWhileReady, !(table_valid_q && pready_q))
  `PMC_ASSERT(LdoReadAlone, !read_q || block_select_read == '0 || ldo_read == '0)
  `PMC_ASSERT(SbxReadAlone, !read_q || !sbx_page_q || (block_select_read == '0 && ldo_read == '0))
  `PMC_ASSERT(ReadDataIdle, busy_q || prdata_q == '0)
  `PMC_ASSERT(ReadInAccess, !read_q || (busy_q && !pready_q && !table_valid_q))
  // a register read completes exactly one cycle after its first access cycle
  `PMC_ASSERT_SEQ(ReadOneWait, read_capture |=> !pready_q ##1 pready_q)
  `PMC_ASSERT_SEQ(ReadOneWaitAccess, read_capture |=> psel_i && penable_i ##1 psel_i && penable_i)

endmodule
