// =============================================================================
// pmc_loop_clock_gen.sv : clock generator model for the divider handshake
// =============================================================================

module pmc_loop_clock_gen
  import pmc_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  input  logic [15:0]                       delay_i,
  input  logic [DivW-1:0]                   initial_divider_i,

  input  logic [NumDomains-1:0]             div_req_i,
  input  logic [NumDomains-1:0][DivW-1:0]   div_value_i,
  output logic [NumDomains-1:0]             div_ack_o,
  output logic [NumDomains-1:0][DivW-1:0]   div_ack_value_o,

  // divider in force
  output logic [NumDomains-1:0][DivW-1:0]   divider_o
);

  `include "pmc_assert.svh"

  logic [NumDomains-1:0]           pending_q;
  logic [NumDomains-1:0][DivW-1:0] value_q;
  logic [NumDomains-1:0][15:0]     timer_q;
  logic [NumDomains-1:0][DivW-1:0] divider_q;

  // ---- Dividers ------------------------------------------------------------
  // The newest request restarts the switch delay, so only it is acknowledged

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      value_q         <= '0;
      timer_q         <= '0;
      div_ack_o       <= '0;
      div_ack_value_o <= '0;
      for (int d = 0; d < NumDomains; d++) divider_q[d] <= initial_divider_i;
    end else begin
      div_ack_o <= '0;
      for (int d = 0; d < NumDomains; d++) begin
        if (div_req_i[d]) begin
          pending_q[d] <= 1'b1;
          value_q[d]   <= div_value_i[d];
          timer_q[d]   <= '0;
        end else if (pending_q[d]) begin
          if (timer_q[d] + 1 >= delay_i) begin
            pending_q[d]       <= 1'b0;
            divider_q[d]       <= value_q[d];
            div_ack_o[d]       <= 1'b1;
            div_ack_value_o[d] <= value_q[d];
          end else begin
            timer_q[d] <= timer_q[d] + 1'b1;
          end
        end
      end
    end
  end

  assign divider_o = divider_q;

  `PMC_ASSERT(DividerValid, !(|div_req_i) || delay_i != 0)

endmodule
