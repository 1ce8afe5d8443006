// =============================================================================
// pmc_fifo.sv : flop-based synchronous FIFO
// =============================================================================

`include "pmc_assert.svh"

module pmc_fifo #(
    parameter int Depth = 4,
    parameter int Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic             full_o,
    output logic             empty_o
);

  localparam int IndexWidth = $clog2(Depth);
  localparam int PointerWidth = IndexWidth + 1;

  logic [Width-1:0] entries_q[Depth];
  logic [PointerWidth-1:0] write_pointer_d;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] occupancy;
  logic push;
  logic pop;

  // ---- Flags and handshakes --------------------------------------------------

  assign occupancy = write_pointer_q - read_pointer_q;
  assign full_o = occupancy == PointerWidth'(Depth);
  assign empty_o = occupancy == '0;

  assign in_ready_o = !full_o;
  assign out_valid_o = !empty_o;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // ---- Pointers --------------------------------------------------------------

  assign write_pointer_d = write_pointer_q + PointerWidth'(push);
  assign read_pointer_d = read_pointer_q + PointerWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      write_pointer_q <= write_pointer_d;
      read_pointer_q  <= read_pointer_d;
    end
  end

  // ---- Storage ---------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_pointer_q[IndexWidth-1:0]] <= in_data_i;
    end
  end

  assign out_data_o = entries_q[read_pointer_q[IndexWidth-1:0]];

  // ---- Checks ----------------------------------------------------------------

  `PMC_ASSERT_INIT(DepthPowerOfTwo, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `PMC_ASSERT_INIT(WidthValid, Width >= 1)

  `PMC_ASSERT(OccupancyInRange, occupancy <= PointerWidth'(Depth))
  `PMC_ASSERT(NoOverflow, !(push && full_o))
  `PMC_ASSERT(NoUnderflow, !(pop && empty_o))
  `PMC_ASSERT_SEQ(OutputHeld, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `PMC_ASSERT_KNOWN(InReadyKnown, in_ready_o)
  `PMC_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `PMC_COVER(FullReached, full_o)

endmodule
