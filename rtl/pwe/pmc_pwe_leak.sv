// =============================================================================
// pmc_pwe_leak.sv : bilinear leakage interpolation, eleven stages
// =============================================================================

module pmc_pwe_leak
  import pmc_pkg::*;
  import pmc_pwe_pkg::*;
(
    input logic clk_i,

    input temp_t                   temp_i,
    input vid_t                    vid_i,
    input logic        [GainW-1:0] scale_i,
    input leak_axis_t              axis_i,
    input leak_table_t             table_i,
    input logic                    table_valid_i,

    // valid eleven cycles after the inputs
    output logic [LeakPowerW-1:0] power_o
);

  `include "pmc_assert.svh"

  localparam int unsigned InterpW = LeakW + WeightFracW;
  localparam int unsigned BlendW = InterpW + WeightFracW;
  localparam int unsigned ScaledW = BlendW + GainW;
  localparam int unsigned ScaleDelay = 7;
  localparam logic [LeakIdxW-1:0] LastPoint = LeakIdxW'(LeakPoints - 1);

  typedef logic [WeightFracW-1:0] frac_weight_t;

  // ===========================================================================
  // Stage 1: axis positions and weights
  // ===========================================================================

  logic signed  [     TempW:0] temp_offset;
  logic         [   TempW-1:0] temp_pos;
  logic         [   TempW-1:0] temp_point;
  logic         [   TempW-1:0] temp_frac;
  logic         [      VidW:0] vid_offset;
  logic         [    VidW-1:0] vid_pos;
  logic         [    VidW-1:0] vid_point;
  logic         [    VidW-1:0] vid_frac;
  frac_weight_t                temp_weight;
  frac_weight_t                vid_weight;

  logic         [LeakIdxW-1:0] i0_q;
  logic         [LeakIdxW-1:0] i1_q;
  logic         [LeakIdxW-1:0] j0_q;
  logic         [LeakIdxW-1:0] j1_q;
  frac_weight_t                wt1_q;
  frac_weight_t                wv1_q;

  assign temp_offset = (TempW + 1)'(signed'(temp_i)) - (TempW + 1)'(signed'(axis_i.temp_base));
  assign temp_pos = temp_offset[TempW] ? '0 : temp_offset[TempW-1:0];
  assign temp_point = temp_pos >> axis_i.temp_shift;
  assign temp_frac = temp_pos & ~({TempW{1'b1}} << axis_i.temp_shift);
  assign temp_weight = WeightFracW'(temp_frac) << (5'd16 - 5'(axis_i.temp_shift));

  assign vid_offset = {1'b0, vid_i} - {1'b0, axis_i.vid_base};
  assign vid_pos = vid_offset[VidW] ? '0 : vid_offset[VidW-1:0];
  assign vid_point = vid_pos >> axis_i.vid_shift;
  assign vid_frac = vid_pos & ~({VidW{1'b1}} << axis_i.vid_shift);
  assign vid_weight = WeightFracW'(vid_frac) << (5'd16 - 5'(axis_i.vid_shift));

  always_ff @(posedge clk_i) begin
    if (temp_point >= TempW'(LastPoint)) begin
      i0_q  <= LastPoint;
      i1_q  <= LastPoint;
      wt1_q <= '0;
    end else begin
      i0_q  <= LeakIdxW'(temp_point);
      i1_q  <= LeakIdxW'(temp_point) + LeakIdxW'(1);
      wt1_q <= temp_weight;
    end
    if (vid_point >= VidW'(LastPoint)) begin
      j0_q  <= LastPoint;
      j1_q  <= LastPoint;
      wv1_q <= '0;
    end else begin
      j0_q  <= LeakIdxW'(vid_point);
      j1_q  <= LeakIdxW'(vid_point) + LeakIdxW'(1);
      wv1_q <= vid_weight;
    end
  end

  // ===========================================================================
  // Stage 2: table points
  // ===========================================================================

  leak_t l00_q;
  leak_t l01_q;
  leak_t l10_q;
  leak_t l11_q;
  frac_weight_t wt2_q;
  frac_weight_t wv2_q;

  always_ff @(posedge clk_i) begin
    l00_q <= table_i.entry[{i0_q, j0_q}];
    l01_q <= table_i.entry[{i0_q, j1_q}];
    l10_q <= table_i.entry[{i1_q, j0_q}];
    l11_q <= table_i.entry[{i1_q, j1_q}];
    wt2_q <= wt1_q;
    wv2_q <= wv1_q;
  end

  // ===========================================================================
  // Stages 3 and 4: interpolation along VID
  // ===========================================================================

  logic         [2*LeakW-1:0] p00;
  logic         [2*LeakW-1:0] p01;
  logic         [2*LeakW-1:0] p10;
  logic         [2*LeakW-1:0] p11;
  leak_t                      l00_3_q;
  leak_t                      l10_3_q;
  frac_weight_t               wt3_q;
  logic         [InterpW-1:0] row0_q;
  logic         [InterpW-1:0] row1_q;
  frac_weight_t               wt4_q;

  pmc_pwe_mul #(
      .AW(LeakW),
      .BW(WeightFracW)
  ) u_mul_p00 (
      .clk_i(clk_i),
      .a_i  (l00_q),
      .b_i  (wv2_q),
      .p_o  (p00)
  );
  pmc_pwe_mul #(
      .AW(LeakW),
      .BW(WeightFracW)
  ) u_mul_p01 (
      .clk_i(clk_i),
      .a_i  (l01_q),
      .b_i  (wv2_q),
      .p_o  (p01)
  );
  pmc_pwe_mul #(
      .AW(LeakW),
      .BW(WeightFracW)
  ) u_mul_p10 (
      .clk_i(clk_i),
      .a_i  (l10_q),
      .b_i  (wv2_q),
      .p_o  (p10)
  );
  pmc_pwe_mul #(
      .AW(LeakW),
      .BW(WeightFracW)
  ) u_mul_p11 (
      .clk_i(clk_i),
      .a_i  (l11_q),
      .b_i  (wv2_q),
      .p_o  (p11)
  );

  always_ff @(posedge clk_i) begin
    l00_3_q <= l00_q;
    l10_3_q <= l10_q;
    wt3_q   <= wt2_q;
    row0_q  <= InterpW'({l00_3_q, 16'b0} - (InterpW + 1)'(p00) + (InterpW + 1)'(p01));
    row1_q  <= InterpW'({l10_3_q, 16'b0} - (InterpW + 1)'(p10) + (InterpW + 1)'(p11));
    wt4_q   <= wt3_q;
  end

  // ===========================================================================
  // Stages 5 to 7: interpolation along temperature
  // ===========================================================================

  logic [InterpW+WeightFracW-1:0] q0;
  logic [InterpW+WeightFracW-1:0] q1;
  logic [            InterpW-1:0] row0_5_q;
  logic [            InterpW-1:0] row0_6_q;
  logic [             BlendW-1:0] blend_q;

  pmc_pwe_mul #(
      .AW(InterpW),
      .BW(WeightFracW)
  ) u_mul_q0 (
      .clk_i(clk_i),
      .a_i  (row0_q),
      .b_i  (wt4_q),
      .p_o  (q0)
  );
  pmc_pwe_mul #(
      .AW(InterpW),
      .BW(WeightFracW)
  ) u_mul_q1 (
      .clk_i(clk_i),
      .a_i  (row1_q),
      .b_i  (wt4_q),
      .p_o  (q1)
  );

  always_ff @(posedge clk_i) begin
    row0_5_q <= row0_q;
    row0_6_q <= row0_5_q;
    blend_q  <= BlendW'({row0_6_q, 16'b0} - (BlendW + 1)'(q0) + (BlendW + 1)'(q1));
  end

  // ===========================================================================
  // Stages 8 to 11: domain scale and rounding
  // ===========================================================================

  logic [ScaleDelay-1:0][GainW-1:0] scale_q;
  logic [   ScaledW-1:0]            scaled;
  logic [   ScaledW-1:0]            rounded;
  logic [LeakPowerW-1:0]            power_q;

  always_ff @(posedge clk_i) begin
    scale_q <= {scale_q[ScaleDelay-2:0], scale_i};
  end

  pmc_pwe_mul #(
      .AW(BlendW),
      .BW(GainW)
  ) u_mul_scale (
      .clk_i(clk_i),
      .a_i  (blend_q),
      .b_i  (scale_q[ScaleDelay-1]),
      .p_o  (scaled)
  );

  assign rounded = (scaled + ScaledW'(1 << 13)) >> 14;

  always_ff @(posedge clk_i) begin
    power_q <= table_valid_i ? LeakPowerW'(rounded) : '0;
  end

  assign power_o = power_q;

  logic unused_rounded;
  assign unused_rounded = ^rounded[ScaledW-1:LeakPowerW];

endmodule
