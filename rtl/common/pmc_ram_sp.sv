// =============================================================================
// pmc_ram_sp.sv : single-port RAM wrapper
// =============================================================================

`include "pmc_assert.svh"

module pmc_ram_sp #(
    parameter int Words = 256,
    parameter int Bits  = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(Words)-1:0] address_i,
    input  logic [         Bits-1:0] write_data_i,
    output logic [         Bits-1:0] read_data_o
);

`ifndef PMC_ASAP7

  // ---- Behavioural model ---------------------------------------------------

  logic [Bits-1:0] memory_q[Words];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[address_i] <= write_data_i;
      end else begin
        read_data_o <= memory_q[address_i];
      end
    end
  end

`else

  // ---- ASAP7 macros ----------------------------------------------------------

  // The platform model of the macro also updates rd_out on a write and drives
  // it unknown while ce_in is low. Read data is therefore only used in the
  // cycle after a read, where the macro and the behavioural model agree.
  if (Words == 256 && Bits == 128) begin : gen_fakeram_256x128
    fakeram_256x128 u_macro (
        .rd_out (read_data_o),
        .addr_in(address_i),
        .we_in  (write_i),
        .wd_in  (write_data_i),
        .clk    (clk_i),
        .ce_in  (enable_i)
    );
  end else if (Words == 256 && Bits == 64) begin : gen_fakeram_256x64
    fakeram_256x64 u_macro (
        .rd_out (read_data_o),
        .addr_in(address_i),
        .we_in  (write_i),
        .wd_in  (write_data_i),
        .clk    (clk_i),
        .ce_in  (enable_i)
    );
  end else begin : gen_no_macro
    $error("pmc_ram_sp: no ASAP7 macro for %0d x %0d", Words, Bits);
  end

`endif

  // ---- Checks ----------------------------------------------------------------

  `PMC_ASSERT_INIT(ShapeValid, Words >= 2 && Bits >= 1)

  if (Words < 2 ** $clog2(Words)) begin : gen_address_check
    `PMC_ASSERT_CLK(AddressInRange, !enable_i || int'(address_i) < Words, clk_i, 1'b1)
  end

endmodule
