// =============================================================================
// pmc_seq_store.sv : P-state RAMs, table engine, mirror and fetch port
// =============================================================================

`include "pmc_assert.svh"

module pmc_seq_store
  import pmc_pkg::*;
  import pmc_seq_pkg::*;
#(
    // The parameter shadows the package count on purpose, so that the proof
    // can build the unit with two domains.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NumDomains = 9,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned Entries    = PstateEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // table bus
    input  table_req_t table_i,
    output table_rsp_t table_o,

    // commits
    input  logic        [NumDomains-1:0] commit_i,
    input  logic        [NumDomains-1:0] flip_i,
    input  logic        [NumDomains-1:0] fail_i,
    output logic        [NumDomains-1:0] checked_o,
    output logic        [NumDomains-1:0] answered_o,
    output commit_rsp_t [NumDomains-1:0] commit_o,
    output logic        [NumDomains-1:0] table_valid_o,

    // mirror of the active bank
    output logic [NumDomains-1:0][Entries-1:0][BudgetW-1:0] mirror_o,
    output vid_t [NumDomains-1:0][Entries-1:0]              vid_column_o,
    output div_t [NumDomains-1:0]                           div0_o,

    // goal row fetch
    input  logic       [NumDomains-1:0] need_active_i,
    input  logic       [NumDomains-1:0] need_shadow_i,
    input  logic       [NumDomains-1:0] need_floor_i,
    input  entry_idx_t [NumDomains-1:0] fetch_entry_i,
    input  entry_idx_t [NumDomains-1:0] floor_entry_i,
    output logic       [NumDomains-1:0] grant_o,
    output logic                        grant_shadow_o,
    output logic                        grant_floor_o,
    output logic       [NumDomains-1:0] data_valid_o,
    output logic                        data_shadow_o,
    output logic                        data_floor_o,
    output row_t                        data_o,

    // rows read by the commit check, for the safety checker
    output logic                        check_valid_o,
    output logic       [DomainIdxW-1:0] check_domain_o,
    output entry_idx_t                  check_entry_o,
    output row_t                        check_row_o
);

  localparam int unsigned DomainW = DomainIdxW;
  localparam int unsigned LastRow = Entries - 1;
  localparam int unsigned JobCycles = Entries + 3;
  localparam int unsigned EntryW = $clog2(Entries);

  typedef logic [DomainW-1:0] domain_t;

  // ===========================================================================
  // Bank state and answers
  // ===========================================================================

  logic [NumDomains-1:0]                           bank_q;
  logic [NumDomains-1:0]                           valid_q;
  logic [NumDomains-1:0]                           checked_q;
  logic [NumDomains-1:0]                           copy_want_q;
  logic [NumDomains-1:0]                           answered_q;
  logic [NumDomains-1:0]                           done_q;
  logic [NumDomains-1:0]                           refused_q;
  logic [NumDomains-1:0]                           failed_q;

  logic [NumDomains-1:0][Entries-1:0][BudgetW-1:0] mirror_q;
  logic [NumDomains-1:0][Entries-1:0][BudgetW-1:0] staging_q;
  div_t [NumDomains-1:0]                           div0_q;
  div_t [NumDomains-1:0]                           staged_div0_q;
  vid_t [NumDomains-1:0][Entries-1:0]              vid_column;

  logic [NumDomains-1:0]                           answer_now;
  logic [NumDomains-1:0]                           check_want;

  assign answer_now = done_q | refused_q | failed_q;
  assign check_want = commit_i & ~answered_o & ~checked_q & ~copy_want_q;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic                                 fetch_go;
  domain_t                              fetch_domain;
  logic                                 fetch_shadow;
  logic                                 fetch_floor;
  logic    [ RamIdxW-1:0]               fetch_ram;
  logic    [RamAddrW-1:0]               fetch_address;

  logic    [ NumRams-1:0]               ram_enable;
  logic    [ NumRams-1:0]               ram_write;
  logic    [ NumRams-1:0][RamAddrW-1:0] ram_address;
  logic    [ NumRams-1:0][    RowW-1:0] ram_write_data;
  logic    [ NumRams-1:0][    RowW-1:0] ram_read_data;

  for (genvar m = 0; m < NumRams; m++) begin : gen_ram
    pmc_ram_sp #(
        .Words(RamWords),
        .Bits (RowW)
    ) u_ram (
        .clk_i       (clk_i),
        .enable_i    (ram_enable[m]),
        .write_i     (ram_write[m]),
        .address_i   (ram_address[m]),
        .write_data_i(ram_write_data[m]),
        .read_data_o (ram_read_data[m])
    );
  end

  // ===========================================================================
  // Table engine
  // ===========================================================================

  job_e                       job_q;
  domain_t                    job_domain_q;
  logic       [JobCountW-1:0] count_q;
  logic                       table_write_q;
  entry_idx_t                 table_entry_q;
  logic                       table_word_q;
  data_t                      table_data_q;
  logic                       table_skip_q;
  logic                       table_ready_q;
  data_t                      table_read_q;
  logic                       check_bad_q;
  vid_t                       check_vid_q;
  div_t                       check_div_q;

  domain_t                    bus_domain;
  entry_idx_t                 bus_entry;
  logic                       bus_word;
  logic                       bus_in_range;

  assign bus_domain = domain_t'(table_i.address[9:6]);
  assign bus_entry = table_i.address[5:1];
  assign bus_word = table_i.address[0];
  assign bus_in_range = (int'(bus_domain) < int'(NumDomains)) && (int'(bus_entry) < int'(Entries)) &&
                        (table_i.address[11:10] == '0);

  logic bus_copy_want;
  logic job_bank;

  always_comb begin
    bus_copy_want = 1'b0;
    job_bank      = 1'b0;
    for (int d = 0; d < NumDomains; d++) begin
      if (bus_domain == domain_t'(d)) begin
        bus_copy_want = copy_want_q[d];
      end
      if (job_domain_q == domain_t'(d)) begin
        job_bank = bank_q[d];
      end
    end
  end

  // job choice when the engine is idle
  job_e    job_next;
  domain_t job_next_domain;

  always_comb begin
    job_next        = JobNone;
    job_next_domain = '0;
    for (int d = NumDomains - 1; d >= 0; d--) begin
      if (check_want[d]) begin
        job_next        = JobCheck;
        job_next_domain = domain_t'(d);
      end
    end
    for (int d = NumDomains - 1; d >= 0; d--) begin
      if (copy_want_q[d]) begin
        job_next        = JobCopy;
        job_next_domain = domain_t'(d);
      end
    end
    if (table_i.valid) begin
      job_next        = JobTable;
      job_next_domain = bus_domain;
      if (bus_in_range && bus_copy_want) begin
        job_next = JobCopy;
      end
    end
  end

  // engine RAM use in the current cycle
  logic                      shadow_bank;
  logic                      active_bank;
  logic       [ RamIdxW-1:0] shadow_ram;
  logic       [ RamIdxW-1:0] active_ram;
  logic       [RamAddrW-1:0] shadow_base;
  logic       [RamAddrW-1:0] active_base;
  entry_idx_t                row_index;
  entry_idx_t                row_previous;
  logic                      engine_read;
  logic                      engine_write;
  logic       [ NumRams-1:0] engine_busy;
  row_t                      shadow_row;
  row_t                      merged_row;

  assign active_bank  = job_bank;
  assign shadow_bank  = !active_bank;
  assign shadow_ram   = ram_of(job_domain_q, shadow_bank);
  assign active_ram   = ram_of(job_domain_q, active_bank);
  assign shadow_base  = base_of(job_domain_q, shadow_bank);
  assign active_base  = base_of(job_domain_q, active_bank);
  assign row_index    = count_q[EntryIdxW-1:0];
  assign row_previous = row_index - entry_idx_t'(1);
  assign shadow_row   = ram_read_data[shadow_ram];

  always_comb begin
    merged_row = shadow_row;
    if (table_word_q) begin
      merged_row[RowW-1:DataW] = table_data_q;
    end else begin
      merged_row[DataW-1:0] = table_data_q;
    end
  end

  always_comb begin
    ram_enable     = '0;
    ram_write      = '0;
    ram_address    = '0;
    ram_write_data = '0;
    engine_busy    = '0;
    engine_read    = 1'b0;
    engine_write   = 1'b0;
    unique case (job_q)
      JobTable: begin
        if (!table_skip_q && count_q == JobCountW'(0)) begin
          ram_enable[shadow_ram]  = 1'b1;
          ram_address[shadow_ram] = shadow_base | RamAddrW'(table_entry_q);
          engine_busy[shadow_ram] = 1'b1;
          engine_read             = 1'b1;
        end
        if (!table_skip_q && table_write_q && count_q == JobCountW'(1)) begin
          ram_enable[shadow_ram]     = 1'b1;
          ram_write[shadow_ram]      = 1'b1;
          ram_address[shadow_ram]    = shadow_base | RamAddrW'(table_entry_q);
          ram_write_data[shadow_ram] = merged_row;
          engine_busy[shadow_ram]    = 1'b1;
          engine_write               = 1'b1;
        end
      end
      JobCheck: begin
        if (count_q <= JobCountW'(LastRow)) begin
          ram_enable[shadow_ram]  = 1'b1;
          ram_address[shadow_ram] = shadow_base | RamAddrW'(row_index);
          engine_busy[shadow_ram] = 1'b1;
          engine_read             = 1'b1;
        end
      end
      JobCopy: begin
        if (count_q <= JobCountW'(LastRow)) begin
          ram_enable[active_ram]  = 1'b1;
          ram_address[active_ram] = active_base | RamAddrW'(row_index);
          engine_busy[active_ram] = 1'b1;
          engine_read             = 1'b1;
        end
        if (count_q >= JobCountW'(1) && count_q <= JobCountW'(LastRow + 1)) begin
          ram_enable[shadow_ram]     = 1'b1;
          ram_write[shadow_ram]      = 1'b1;
          ram_address[shadow_ram]    = shadow_base | RamAddrW'(row_previous);
          ram_write_data[shadow_ram] = ram_read_data[active_ram];
          engine_busy[shadow_ram]    = 1'b1;
          engine_write               = 1'b1;
        end
      end
      default: ;
    endcase

    // fetch reads go to RAMs the engine leaves free this cycle
    if (fetch_go) begin
      ram_enable[fetch_ram]  = 1'b1;
      ram_address[fetch_ram] = fetch_address;
    end
  end

  // check of one shadow row
  row_t check_row;
  logic check_row_bad;

  assign check_row = shadow_row;
  assign check_row_bad = (check_row.vid > vid_t'(VidMax)) || (check_row.divider == '0) ||
                         (count_q > JobCountW'(1) &&
                          (check_row.vid < check_vid_q || check_row.divider < check_div_q));

  logic job_last;

  assign job_last = (job_q == JobTable) ? (count_q == JobCountW'(TableCycles - 2))
                                        : (count_q == JobCountW'(JobCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q         <= JobNone;
      job_domain_q  <= '0;
      count_q       <= '0;
      table_write_q <= 1'b0;
      table_entry_q <= '0;
      table_word_q  <= 1'b0;
      table_data_q  <= '0;
      table_skip_q  <= 1'b0;
      table_ready_q <= 1'b0;
      table_read_q  <= '0;
      check_bad_q   <= 1'b0;
      check_vid_q   <= '0;
      check_div_q   <= '0;
    end else begin
      table_ready_q <= 1'b0;
      if (job_q == JobNone) begin
        count_q <= '0;
        if (job_next != JobNone) begin
          job_q         <= job_next;
          job_domain_q  <= job_next_domain;
          table_write_q <= table_i.write;
          table_entry_q <= bus_entry;
          table_word_q  <= bus_word;
          table_data_q  <= table_i.write_data;
          table_skip_q  <= !bus_in_range;
          check_bad_q   <= 1'b0;
        end
      end else begin
        count_q <= count_q + JobCountW'(1);
        if (job_last) begin
          job_q <= JobNone;
        end
      end

      // table access answer
      if (job_q == JobTable && count_q == JobCountW'(1)) begin
        table_ready_q <= 1'b1;
        if (table_skip_q) begin
          table_read_q <= '0;
        end else begin
          table_read_q <= table_word_q ? shadow_row[RowW-1:DataW] : shadow_row[DataW-1:0];
        end
      end

      // check rows arrive one cycle after their read
      if (job_q == JobCheck && count_q >= JobCountW'(1) && count_q <= JobCountW'(LastRow + 1)) begin
        check_vid_q <= check_row.vid;
        check_div_q <= check_row.divider;
        if (check_row_bad) begin
          check_bad_q <= 1'b1;
        end
      end
    end
  end

  assign table_o.ready     = table_ready_q;
  assign table_o.read_data = table_read_q;

  // ===========================================================================
  // Commit state, mirror and staging
  // ===========================================================================

  logic check_end;

  assign check_end = (job_q == JobCheck) && (count_q == JobCountW'(LastRow + 2));

  for (genvar d = 0; d < NumDomains; d++) begin : gen_domain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q[d]        <= 1'b0;
        valid_q[d]       <= 1'b0;
        checked_q[d]     <= 1'b0;
        copy_want_q[d]   <= 1'b0;
        answered_q[d]    <= 1'b0;
        done_q[d]        <= 1'b0;
        refused_q[d]     <= 1'b0;
        failed_q[d]      <= 1'b0;
        mirror_q[d]      <= '0;
        staging_q[d]     <= '0;
        div0_q[d]        <= '0;
        staged_div0_q[d] <= '0;
      end else begin
        done_q[d]     <= flip_i[d];
        failed_q[d]   <= fail_i[d];
        refused_q[d]  <= check_end && job_domain_q == domain_t'(d) && check_bad_q;
        answered_q[d] <= (answered_q[d] || answer_now[d]) && commit_i[d];

        // staging while the shadow is checked
        if (job_q == JobCheck && job_domain_q == domain_t'(d) && count_q >= JobCountW'(1) &&
            count_q <= JobCountW'(LastRow + 1)) begin
          staging_q[d][row_previous[EntryW-1:0]] <= check_row.nominal;
          if (count_q == JobCountW'(1)) begin
            staged_div0_q[d] <= check_row.divider;
          end
        end
        if (check_end && job_domain_q == domain_t'(d) && !check_bad_q) begin
          checked_q[d] <= 1'b1;
        end

        // copy starts clear the request
        if (job_q == JobNone && job_next == JobCopy && job_next_domain == domain_t'(d)) begin
          copy_want_q[d] <= 1'b0;
        end

        if (fail_i[d]) begin
          checked_q[d] <= 1'b0;
        end

        // bank flip
        if (flip_i[d]) begin
          bank_q[d]      <= !bank_q[d];
          valid_q[d]     <= 1'b1;
          checked_q[d]   <= 1'b0;
          copy_want_q[d] <= 1'b1;
          mirror_q[d]    <= staging_q[d];
          div0_q[d]      <= staged_div0_q[d];
        end
      end
    end

    // VID column of the active bank, clusters only
    if (d < NumClusters) begin : gen_vid_column
      vid_t [Entries-1:0] column_q;
      vid_t [Entries-1:0] staged_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          column_q <= '0;
          staged_q <= '0;
        end else begin
          if (job_q == JobCheck && job_domain_q == domain_t'(d) && count_q >= JobCountW'(1) &&
              count_q <= JobCountW'(LastRow + 1)) begin
            staged_q[row_previous[EntryW-1:0]] <= check_row.vid;
          end
          if (flip_i[d]) begin
            column_q <= staged_q;
          end
        end
      end

      assign vid_column[d] = column_q;
    end else begin : gen_no_vid_column
      assign vid_column[d] = '0;
    end

    assign commit_o[d].done    = done_q[d];
    assign commit_o[d].refused = refused_q[d];
    assign commit_o[d].failed  = failed_q[d];
  end

  assign checked_o     = checked_q;
  assign answered_o    = answered_q | answer_now;
  assign table_valid_o = valid_q;
  assign mirror_o      = mirror_q;
  assign vid_column_o  = vid_column;
  assign div0_o        = div0_q;

  // ===========================================================================
  // Fetch port
  // ===========================================================================

  domain_t               fetch_pointer_q;
  logic                  fetch_valid_q;
  domain_t               fetch_domain_q;
  logic                  fetch_shadow_q;
  logic                  fetch_floor_q;
  logic    [RamIdxW-1:0] fetch_ram_q;

  always_comb begin
    fetch_go      = 1'b0;
    fetch_domain  = '0;
    fetch_shadow  = 1'b0;
    fetch_floor   = 1'b0;
    fetch_ram     = '0;
    fetch_address = '0;
    for (int i = 0; i < NumDomains; i++) begin
      int                       index;
      logic                     bank;
      logic                     floor;
      entry_idx_t               entry;
      logic       [RamIdxW-1:0] ram;
      bank  = 1'b0;
      floor = 1'b0;
      entry = '0;
      ram   = '0;
      index = int'(fetch_pointer_q) + i;
      if (index >= int'(NumDomains)) begin
        index = index - int'(NumDomains);
      end
      if (!fetch_go && (need_active_i[index] || need_shadow_i[index] || need_floor_i[index])) begin
        floor = !need_active_i[index] && !need_shadow_i[index];
        entry = floor ? floor_entry_i[index] : fetch_entry_i[index];
        bank  = (need_active_i[index] || floor) ? bank_q[index] : !bank_q[index];
        ram   = ram_of(domain_t'(index), bank);
        if (!engine_busy[ram]) begin
          fetch_go      = 1'b1;
          fetch_domain  = domain_t'(index);
          fetch_shadow  = !need_active_i[index] && !floor;
          fetch_floor   = floor;
          fetch_ram     = ram;
          fetch_address = base_of(domain_t'(index), bank) | RamAddrW'(entry);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pointer_q <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_domain_q  <= '0;
      fetch_shadow_q  <= 1'b0;
      fetch_floor_q   <= 1'b0;
      fetch_ram_q     <= '0;
    end else begin
      fetch_valid_q  <= fetch_go;
      fetch_domain_q <= fetch_domain;
      fetch_shadow_q <= fetch_shadow;
      fetch_floor_q  <= fetch_floor;
      fetch_ram_q    <= fetch_ram;
      if (fetch_go) begin
        fetch_pointer_q <= (int'(fetch_domain) == int'(NumDomains) - 1) ? '0
                                                                         : fetch_domain + domain_t'(1);
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      grant_o[d]      = fetch_go && fetch_domain == domain_t'(d);
      data_valid_o[d] = fetch_valid_q && fetch_domain_q == domain_t'(d);
    end
  end

  assign grant_shadow_o = fetch_shadow;
  assign grant_floor_o = fetch_floor;
  assign data_shadow_o = fetch_shadow_q;
  assign data_floor_o = fetch_floor_q;
  assign data_o = ram_read_data[fetch_ram_q];

  // ===========================================================================
  // Check snoop
  // ===========================================================================

  assign check_valid_o  = job_q == JobCheck && count_q >= JobCountW'(1) &&
                          count_q <= JobCountW'(LastRow + 1);
  assign check_domain_o = job_domain_q;
  assign check_entry_o = row_previous;
  assign check_row_o = check_row;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic unused_engine;

  assign unused_engine = ^{engine_read, engine_write, check_row.vsq, check_row.vinv};

  for (genvar d = 0; d < NumDomains; d++) begin : gen_answer_check
    `PMC_ASSERT(OneAnswer, 2'(done_q[d]) + 2'(refused_q[d]) + 2'(failed_q[d]) <= 2'(1))
  end
  `PMC_ASSERT(FlipNeedsCheck, (flip_i & ~checked_q) == '0)
  `PMC_ASSERT(FetchNotOnEngineRam, !fetch_go || !engine_busy[fetch_ram])
  `PMC_ASSERT(TableDomainInRange, !table_i.valid || bus_in_range)

`ifndef SYNTHESIS
  // table bus answer bound
  localparam int unsigned AnswerMax = 2 * JobCycles + 4;
  localparam int unsigned WaitW = $clog2(AnswerMax + 1);

  logic [WaitW-1:0] table_wait_q;
  logic             table_waiting;
  logic             own_copy;
  logic             own_table;

  assign table_waiting = table_i.valid && !table_o.ready;
  assign own_copy      = job_q == JobCopy && job_domain_q == bus_domain && bus_in_range;
  assign own_table     = job_q == JobTable && count_q <= JobCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
    end else if (!table_waiting) begin
      table_wait_q <= '0;
    end else if (table_wait_q != WaitW'(AnswerMax)) begin
      table_wait_q <= table_wait_q + WaitW'(1);
    end
  end

  // The access waits for at most the running job and the copy of its own
  // domain. The invariants below carry that argument through the proof.
  `PMC_ASSERT(TableAnswerBound, !table_waiting || table_wait_q < WaitW'(AnswerMax))
  `PMC_ASSERT(
      TableWaitIdle,
      !(table_waiting && job_q == JobNone) || table_wait_q <= WaitW'(bus_in_range && bus_copy_want ? JobCycles : 2 * JobCycles + 1))
  `PMC_ASSERT(
      TableWaitOwnCopy,
      !(table_waiting && own_copy) || table_wait_q <= WaitW'(JobCycles + 1) + WaitW'(count_q))
  `PMC_ASSERT(
      TableWaitOwnTable,
      !(table_waiting && own_table) || table_wait_q <= WaitW'(2 * JobCycles + 2) + WaitW'(count_q))
  `PMC_ASSERT(
      TableWaitOtherJob,
      !(table_waiting && job_q != JobNone && !own_copy && !own_table) || table_wait_q <= WaitW'(count_q))
  `PMC_ASSERT(CopyNotDueAgain,
              !(job_q == JobCopy && (copy_want_q[job_domain_q] || checked_q[job_domain_q])))
`endif

endmodule
