`include "cfi_assert.svh"

// octant reduction, ratio, arctangent and unfold, stages 2 to 16
module cfi_est_phase
  import cfi_pkg::*;
  import cfi_est_tables_pkg::*;
#(
    parameter  int unsigned Stages = 21,
    localparam int unsigned ShiftW = $clog2(SumW)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // each module checks only the stages it owns
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [     Stages:1] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [     SumW-1:0] re_i,
    input  logic signed [     SumW-1:0] im_i,
    output logic        [    MantW-1:0] mant_o,
    output logic        [   ShiftW-1:0] shift_o,
    output logic                        zero_o,
    output logic        [SqrtBaseW-1:0] root_o,
    output logic signed [   PhaseW-1:0] phase_o
);

  localparam int unsigned RatioProdW = MantW + RecipBaseW;
  localparam int unsigned FracW = RatioW - AtanSegW;
  localparam int unsigned AtanProdW = AtanSlopeW + FracW;
  localparam int unsigned SqrtProdW = SqrtSlopeW + FracW;
  localparam int unsigned AngleW = AtanBaseW + 1;
  localparam int unsigned OctantW = 10;
  localparam int unsigned OctantDepth = 12;

  typedef struct packed {
    logic swap;
    logic neg_re;
    logic neg_im;
  } octant_t;

  // stage 2, magnitudes
  logic [SumW-1:0] s2_abs_re_q;
  logic [SumW-1:0] s2_abs_im_q;
  logic s2_neg_re_q;
  logic s2_neg_im_q;

  always_ff @(posedge clk_i) begin
    s2_abs_re_q <= re_i[SumW-1] ? SumW'(-re_i) : SumW'(re_i);
    s2_abs_im_q <= im_i[SumW-1] ? SumW'(-im_i) : SumW'(im_i);
    s2_neg_re_q <= re_i[SumW-1];
    s2_neg_im_q <= im_i[SumW-1];
  end

  // stage 3, larger and smaller component
  logic [SumW-1:0] s3_large_q;
  logic [SumW-1:0] s3_small_q;
  octant_t s3_octant_q;
  logic swap;

  assign swap = s2_abs_im_q > s2_abs_re_q;

  always_ff @(posedge clk_i) begin
    s3_large_q  <= swap ? s2_abs_im_q : s2_abs_re_q;
    s3_small_q  <= swap ? s2_abs_re_q : s2_abs_im_q;
    s3_octant_q <= '{swap: swap, neg_re: s2_neg_re_q, neg_im: s2_neg_im_q};
  end

  // stages 4 and 5, leading zeros of the larger component
  logic [ShiftW-1:0] s5_shift;
  logic s5_zero;
  logic [SumW-1:0] s4_large_q;
  logic [SumW-1:0] s4_small_q;
  logic [SumW-1:0] s5_large_q;
  logic [SumW-1:0] s5_small_q;

  cfi_est_lzc #(
      .Width(SumW)
  ) u_lzc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i[5]),
      .value_i(s3_large_q),
      .count_o(s5_shift),
      .zero_o (s5_zero)
  );

  always_ff @(posedge clk_i) begin
    s4_large_q <= s3_large_q;
    s4_small_q <= s3_small_q;
    s5_large_q <= s4_large_q;
    s5_small_q <= s4_small_q;
  end

  // stage 6, mantissas
  logic [MantW-1:0] large_norm;
  logic [MantW-1:0] small_norm;
  logic [MantW-1:0] s6_large_q;
  logic [MantW-1:0] s6_small_q;

  assign large_norm = MantW'((s5_large_q << s5_shift) >> (SumW - MantW));
  assign small_norm = MantW'((s5_small_q << s5_shift) >> (SumW - MantW));

  always_ff @(posedge clk_i) begin
    s6_large_q <= large_norm;
    s6_small_q <= small_norm;
  end

  // stages 7 to 9, reciprocal of the larger mantissa
  logic [RecipBaseW-1:0] s9_recip;
  logic [MantW-1:0] s9_small;

  cfi_est_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i[9]),
      .mant_i (s6_large_q),
      .recip_o(s9_recip)
  );

  cfi_est_delay #(
      .Width(MantW),
      .Depth(3)
  ) u_small_delay (
      .clk_i (clk_i),
      .data_i(s6_small_q),
      .data_o(s9_small)
  );

  // stage 10, ratio partial products, split on the reciprocal for timing
  localparam int unsigned RecipLowW = RecipBaseW / 2;
  localparam int unsigned PartialW = MantW + RecipBaseW - RecipLowW;

  logic [PartialW-1:0] s10_low_prod_q;
  logic [PartialW-1:0] s10_high_prod_q;

  always_ff @(posedge clk_i) begin
    s10_low_prod_q  <= s9_small * s9_recip[RecipLowW-1:0];
    s10_high_prod_q <= s9_small * s9_recip[RecipBaseW-1:RecipLowW];
  end

  // stage 11, ratio summed and rounded to 16 fraction bits, held below one
  localparam int unsigned RatioFullW = RatioProdW - RatioW;
  localparam logic [RatioProdW-1:0] RatioHalf = 1 << (RatioW - 1);
  localparam logic [RatioFullW-1:0] RatioMax = (1 << RatioW) - 1;

  logic [RatioFullW-1:0] ratio_full;
  logic [RatioW-1:0] s11_ratio_q;

  assign ratio_full = RatioFullW'(((RatioProdW'(s10_high_prod_q) << RecipLowW) +
                                    RatioProdW'(s10_low_prod_q) + RatioHalf) >> RatioW);

  always_ff @(posedge clk_i) begin
    if (ratio_full > RatioMax) begin
      s11_ratio_q <= '1;
    end else begin
      s11_ratio_q <= RatioW'(ratio_full);
    end
  end

  // stage 12, arctangent and root table reads
  logic [AtanSegW-1:0] atan_segment;
  logic [SqrtSegW-1:0] sqrt_segment;
  logic [AtanBaseW-1:0] s12_atan_base_q;
  logic [AtanSlopeW-1:0] s12_atan_slope_q;
  logic [SqrtBaseW-1:0] s12_sqrt_base_q;
  logic [SqrtSlopeW-1:0] s12_sqrt_slope_q;
  logic [FracW-1:0] s12_frac_q;

  assign atan_segment = s11_ratio_q[RatioW-1-:AtanSegW];
  assign sqrt_segment = s11_ratio_q[RatioW-1-:SqrtSegW];

  always_ff @(posedge clk_i) begin
    s12_atan_base_q <= AtanBase[atan_segment];
    s12_atan_slope_q <= AtanSlope[atan_segment];
    s12_sqrt_base_q <= SqrtBase[sqrt_segment];
    s12_sqrt_slope_q <= SqrtSlope[sqrt_segment];
    s12_frac_q <= s11_ratio_q[FracW-1:0];
  end

  // stage 13, slope products
  logic [AtanBaseW-1:0] s13_atan_base_q;
  logic [AtanProdW-1:0] s13_atan_prod_q;
  logic [SqrtBaseW-1:0] s13_sqrt_base_q;
  logic [SqrtProdW-1:0] s13_sqrt_prod_q;

  always_ff @(posedge clk_i) begin
    s13_atan_base_q <= s12_atan_base_q;
    s13_atan_prod_q <= s12_atan_slope_q * s12_frac_q;
    s13_sqrt_base_q <= s12_sqrt_base_q;
    s13_sqrt_prod_q <= s12_sqrt_slope_q * s12_frac_q;
  end

  // stage 14, interpolation
  logic [AtanProdW-1:0] atan_rounded;
  logic [SqrtProdW-1:0] sqrt_rounded;
  logic [AngleW-1:0] s14_angle_q;
  logic [SqrtBaseW-1:0] s14_root_q;

  assign atan_rounded = s13_atan_prod_q + AtanProdW'(1 << (FracW - 1));
  assign sqrt_rounded = s13_sqrt_prod_q + SqrtProdW'(1 << (FracW - 1));

  always_ff @(posedge clk_i) begin
    s14_angle_q <= AngleW'(s13_atan_base_q) + AngleW'(atan_rounded >> FracW);
    s14_root_q  <= s13_sqrt_base_q + SqrtBaseW'(sqrt_rounded >> FracW);
  end

  // stage 15, first-octant angle in phase steps
  logic [ AngleW-1:0] angle_rounded;
  logic [OctantW-1:0] s15_angle_q;

  assign angle_rounded = s14_angle_q + AngleW'(32);

  always_ff @(posedge clk_i) begin
    s15_angle_q <= OctantW'(angle_rounded >> 6);
  end

  // stage 16, unfold to the full circle
  octant_t s15_octant;
  logic [PhaseW-1:0] quadrant;
  logic [PhaseW-1:0] half;
  logic [PhaseW-1:0] circle;

  cfi_est_delay #(
      .Width($bits(octant_t)),
      .Depth(OctantDepth)
  ) u_octant_delay (
      .clk_i (clk_i),
      .data_i(s3_octant_q),
      .data_o(s15_octant)
  );

  assign quadrant = s15_octant.swap ? PhaseW'(1024) - PhaseW'(s15_angle_q) : PhaseW'(s15_angle_q);
  assign half = s15_octant.neg_re ? PhaseW'(2048) - quadrant : quadrant;
  assign circle = s15_octant.neg_im ? -half : half;

  always_ff @(posedge clk_i) begin
    phase_o <= circle;
  end

  assign mant_o  = s6_large_q;
  assign shift_o = s5_shift;
  assign zero_o  = s5_zero;
  assign root_o  = s14_root_q;

  `CFI_ASSERT(PhaseOrdered, valid_i[3] |-> s3_large_q >= s3_small_q)
  `CFI_ASSERT(PhaseNormalised, valid_i[6] && !$past(s5_zero) |-> s6_large_q[MantW-1])
  `CFI_ASSERT(PhaseMantOrdered, valid_i[6] |-> s6_large_q >= s6_small_q)
  `CFI_ASSERT(PhaseOctantRange, valid_i[15] |-> s15_angle_q <= OctantW'(512))
  `CFI_ASSERT(PhaseRootRange, valid_i[14] |-> s14_root_q >= SqrtBaseW'(1 << 15))

endmodule
