// =============================================================================
// seq_vsafe_ram.sv : proof model of the RAM, rows in use only
// =============================================================================

// With two domains and four entries the sequencer uses rows 0 to 3 and 96 to
// 99 of each RAM. The model keeps those eight rows and asserts that no other
// row is touched. It stores only the VID and divider fields (bits 15:0). The
// upper 48 bits of every read are left undriven, so the proof takes them as
// free inputs, a superset of any stored value.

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

  localparam int unsigned KeptBits = 16;

  logic [    KeptBits-1:0] memory_q[8];
  logic [    KeptBits-1:0] kept_q;
  wire  [Bits-1:KeptBits]  free;
  logic [             2:0] row;
  logic                    used;

  assign row = {address_i[5], address_i[1:0]};
  assign used = address_i[7:6] == 2'b01 ? address_i[4:2] == '0 && address_i[5] :
                address_i[7:2] == '0;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        memory_q[row] <= write_data_i[KeptBits-1:0];
      end else begin
        kept_q <= memory_q[row];
      end
    end
  end

  assign read_data_o = {free, kept_q};

  always @(posedge clk_i) begin
    if (enable_i) begin
      rows_in_use : assert (used);
    end
  end

endmodule
