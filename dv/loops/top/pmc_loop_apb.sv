// =============================================================================
// pmc_loop_apb.sv : APB4 master for test commands and interval samples
// =============================================================================

module pmc_loop_apb
  import pmc_pkg::*;
#(
  parameter int unsigned NumSamples = 8
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // test command, taken when host_req_i differs from the last one served
  input  logic                                host_req_i,
  input  logic                                host_write_i,
  input  logic [15:0]                         host_addr_i,
  input  logic [31:0]                         host_wdata_i,
  output logic                                host_done_o,
  output logic [31:0]                         host_rdata_o,
  output logic                                host_error_o,

  // register reads started by sample_i, results held until the next
  input  logic                                sample_i,
  input  logic [NumSamples-1:0][15:0]         sample_addr_i,
  output logic [NumSamples-1:0][31:0]         sample_o,
  output logic                                sample_done_o,
  output logic [31:0]                         sample_misses_o,

  // APB4
  output logic                                psel_o,
  output logic                                penable_o,
  output logic [15:0]                         paddr_o,
  output logic                                pwrite_o,
  output logic [31:0]                         pwdata_o,
  output logic [3:0]                          pstrb_o,
  input  logic                                pready_i,
  input  logic [31:0]                         prdata_i,
  input  logic                                pslverr_i
);

  `include "pmc_assert.svh"

  typedef enum logic [1:0] {
    Idle,
    Setup,
    Access
  } state_e;

  localparam int unsigned IndexW = $clog2(NumSamples + 1);

  state_e            state_q;
  logic              served_q;
  logic              sampling_q;
  logic [IndexW-1:0] index_q;
  logic              from_host_q;

  // ---- Transfer ------------------------------------------------------------------
  // Samples go first, so a test command waits for the reads of the interval

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= Idle;
      served_q        <= 1'b0;
      sampling_q      <= 1'b0;
      index_q         <= '0;
      from_host_q     <= 1'b0;
      host_done_o     <= 1'b0;
      host_rdata_o    <= '0;
      host_error_o    <= 1'b0;
      sample_o        <= '0;
      sample_done_o   <= 1'b0;
      sample_misses_o <= '0;
      psel_o          <= 1'b0;
      penable_o       <= 1'b0;
      paddr_o         <= '0;
      pwrite_o        <= 1'b0;
      pwdata_o        <= '0;
      pstrb_o         <= '0;
    end else begin
      host_done_o   <= 1'b0;
      sample_done_o <= 1'b0;

      if (sample_i) begin
        if (sampling_q) sample_misses_o <= sample_misses_o + 1;
        sampling_q <= 1'b1;
        index_q    <= '0;
      end

      unique case (state_q)
        Idle: begin
          if (sampling_q && !sample_i) begin
            psel_o      <= 1'b1;
            paddr_o     <= sample_addr_i[index_q];
            pwrite_o    <= 1'b0;
            pwdata_o    <= '0;
            pstrb_o     <= '0;
            from_host_q <= 1'b0;
            state_q     <= Setup;
          end else if (host_req_i != served_q && !sample_i) begin
            psel_o      <= 1'b1;
            paddr_o     <= host_addr_i;
            pwrite_o    <= host_write_i;
            pwdata_o    <= host_wdata_i;
            pstrb_o     <= host_write_i ? 4'hF : 4'h0;
            from_host_q <= 1'b1;
            state_q     <= Setup;
          end
        end
        Setup: begin
          penable_o <= 1'b1;
          state_q   <= Access;
        end
        Access: begin
          if (pready_i) begin
            psel_o    <= 1'b0;
            penable_o <= 1'b0;
            state_q   <= Idle;
            if (from_host_q) begin
              served_q     <= host_req_i;
              host_done_o  <= 1'b1;
              host_rdata_o <= prdata_i;
              host_error_o <= pslverr_i;
            end else begin
              sample_o[index_q] <= prdata_i;
              if (index_q == IndexW'(NumSamples - 1)) begin
                sampling_q    <= 1'b0;
                sample_done_o <= 1'b1;
              end else begin
                index_q <= index_q + 1'b1;
              end
            end
          end
        end
        default: state_q <= Idle;
      endcase
    end
  end

  `PMC_ASSERT(SampleIndexInRange, index_q < IndexW'(NumSamples))

endmodule
