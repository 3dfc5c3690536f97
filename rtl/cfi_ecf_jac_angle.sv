`include "cfi_assert.svh"

module cfi_ecf_jac_angle #(
    parameter int unsigned TagW = 3,
    parameter int unsigned HW = 38,
    parameter int unsigned RotW = 29,
    parameter int unsigned RotFrac = 27
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic        [TagW-1:0] tag_i,
    input  logic                   identity_i,
    input  logic signed [  HW-1:0] diag_p_i,
    input  logic signed [  HW-1:0] diag_q_i,
    input  logic signed [  HW-1:0] off_re_i,
    input  logic signed [  HW-1:0] off_im_i,
    input  logic                   off_conj_i,
    output logic                   valid_o,
    output logic        [TagW-1:0] tag_o,
    output logic signed [RotW-1:0] cos_o,
    output logic signed [RotW-1:0] sin_re_o,
    output logic signed [RotW-1:0] sin_im_o
);

  localparam int unsigned RsqrtLatency = 10;
  localparam int unsigned MantW = 26;
  localparam int unsigned ExpW = 8;
  localparam int unsigned DeltaW = HW + 1;
  localparam int unsigned SplitW = 20;
  localparam int unsigned LowProdW = DeltaW + SplitW + 1;
  localparam int unsigned HighProdW = 2 * DeltaW - SplitW;
  localparam int unsigned SquareW = 2 * HW;
  localparam int unsigned RadiusW = 2 * HW + 2;
  localparam int unsigned HalfW = 6;
  localparam int unsigned ProdW = DeltaW + MantW + 1;
  localparam int unsigned AngleW = 28;
  localparam int unsigned HalfAngleW = 29;
  localparam int unsigned HalfProdW = AngleW + MantW + 1;
  localparam int unsigned MantLowW = MantW / 2;
  localparam int unsigned AngleFrac = 26;
  localparam int unsigned HalfShift = 3 * AngleFrac / 2 - RotFrac;
  localparam logic signed [RotW-1:0] One = RotW'(1) <<< RotFrac;

  // stage 1, pivot entries
  logic [3:0] valid_q;
  logic [TagW-1:0] tag_q[4];
  logic identity_q[4];
  logic signed [DeltaW-1:0] delta_q;
  logic signed [HW-1:0] off_re_q;
  logic signed [HW-1:0] off_im_q;
  logic off_conj_q;

  // stages 2 and 3, squares of δ, hr and hi in two partial products each, and signs
  logic signed [DeltaW-1:0] square_in[3];
  logic signed [LowProdW-1:0] low_prod_q[3];
  logic signed [HighProdW-1:0] high_prod_q[3];
  logic [SquareW-1:0] square_q[3];
  logic [DeltaW-1:0] delta_abs_q[2:4];
  logic signed [DeltaW-1:0] signed_re_q[2:4];
  logic signed [DeltaW-1:0] signed_im_q[2:4];

  // stage 4, r2
  logic [RadiusW-1:0] radius_q;

  // held across the first reciprocal square root
  logic [DeltaW-1:0] delta_abs_hold_q[RsqrtLatency];
  logic signed [DeltaW-1:0] signed_re_hold_q[RsqrtLatency];
  logic signed [DeltaW-1:0] signed_im_hold_q[RsqrtLatency];
  logic [TagW-1:0] tag_hold_q[RsqrtLatency];
  logic identity_hold_q[RsqrtLatency];

  logic radius_valid;
  logic [MantW-1:0] radius_mant;
  logic signed [ExpW-1:0] radius_exp;

  // stages 15 to 17, double angle
  logic [2:0] angle_valid_q;
  logic [TagW-1:0] angle_tag_q[3];
  logic angle_identity_q[3];
  logic [HalfW-1:0] angle_shift_q;
  logic [ProdW-1:0] cos_prod_q;
  logic signed [ProdW-1:0] sin_re_prod_q;
  logic signed [ProdW-1:0] sin_im_prod_q;
  logic [ProdW-1:0] cos_shift_q;
  logic signed [ProdW-1:0] sin_re_shift_q;
  logic signed [ProdW-1:0] sin_im_shift_q;
  logic [AngleW-1:0] cos2_q;
  logic signed [AngleW-1:0] sin2_re_q;
  logic signed [AngleW-1:0] sin2_im_q;
  logic [HalfAngleW-1:0] half_in_q;

  // held across the second reciprocal square root
  logic [AngleW-1:0] cos2_hold_q[RsqrtLatency];
  logic signed [AngleW-1:0] sin2_re_hold_q[RsqrtLatency];
  logic signed [AngleW-1:0] sin2_im_hold_q[RsqrtLatency];
  logic [TagW-1:0] tag_half_q[RsqrtLatency];
  logic identity_half_q[RsqrtLatency];

  logic half_valid;
  logic [MantW-1:0] half_mant;
  logic signed [ExpW-1:0] half_exp;

  // stages 28 and 29, half angle, each product in two partial products of the low and high half of w
  logic out_valid_q;
  logic [TagW-1:0] out_tag_q;
  logic out_identity_q;
  logic out_long_q;
  logic [HalfProdW-1:0] cos_low_q;
  logic [HalfProdW-1:0] cos_high_q;
  logic signed [HalfProdW-1:0] sin_re_low_q;
  logic signed [HalfProdW-1:0] sin_re_high_q;
  logic signed [HalfProdW-1:0] sin_im_low_q;
  logic signed [HalfProdW-1:0] sin_im_high_q;
  logic [HalfProdW-1:0] cos_half;
  logic signed [HalfProdW-1:0] sin_re_half;
  logic signed [HalfProdW-1:0] sin_im_half;
  logic [HalfProdW-1:0] cos_base;
  logic [HalfProdW-1:0] mant_low;
  logic [HalfProdW-1:0] mant_high;

  logic [HalfW-1:0] radius_half;
  logic [HalfW-1:0] shift_less;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdW-1:0] cos_round;
  logic signed [ProdW-1:0] sin_re_round;
  logic signed [ProdW-1:0] sin_im_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AngleW-1:0] sin2_re;
  logic signed [AngleW-1:0] sin2_im;
  logic [AngleW-1:0] cos2;
  logic [HalfProdW-1:0] cos_long;
  logic signed [HalfProdW-1:0] sin_re_long;
  logic signed [HalfProdW-1:0] sin_im_long;

  function automatic logic [SquareW-1:0] square_sum(logic signed [HighProdW-1:0] high,
                                                    logic signed [LowProdW-1:0] low);
    // the square is below 2^76, so the top bits of the sum are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [2*DeltaW-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = ((2 * DeltaW)'(high) <<< SplitW) + (2 * DeltaW)'(low);
    return sum[SquareW-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      angle_valid_q <= '0;
      out_valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
      angle_valid_q <= {angle_valid_q[1:0], radius_valid};
      out_valid_q <= half_valid;
      valid_o <= out_valid_q;
    end
  end

  // stage 1
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      tag_q[0] <= tag_i;
      identity_q[0] <= identity_i || (off_re_i == '0 && off_im_i == '0);
      delta_q <= DeltaW'(diag_q_i) - DeltaW'(diag_p_i);
      off_re_q <= off_re_i;
      off_im_q <= off_im_i;
      off_conj_q <= off_conj_i;
    end
  end

  // stage 2, x^2 = x·x_high·2^20 + x·x_low, and the sign of δ and the conjugate flag fold into sign(δ)·h
  assign square_in[0] = delta_q;
  assign square_in[1] = DeltaW'(off_re_q);
  assign square_in[2] = DeltaW'(off_im_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      tag_q[1] <= tag_q[0];
      identity_q[1] <= identity_q[0];
      for (int unsigned n = 0; n < 3; n++) begin
        low_prod_q[n]  <= square_in[n] * $signed({1'b0, square_in[n][SplitW-1:0]});
        high_prod_q[n] <= square_in[n] * $signed(square_in[n][DeltaW-1:SplitW]);
      end
      delta_abs_q[2] <= delta_q[DeltaW-1] ? -delta_q : delta_q;
      signed_re_q[2] <= delta_q[DeltaW-1] ? -DeltaW'(off_re_q) : DeltaW'(off_re_q);
      signed_im_q[2] <= (delta_q[DeltaW-1] ^ off_conj_q) ? -DeltaW'(off_im_q) : DeltaW'(off_im_q);
    end
  end

  // stage 3, squares
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      tag_q[2] <= tag_q[1];
      identity_q[2] <= identity_q[1];
      for (int unsigned n = 0; n < 3; n++) begin
        square_q[n] <= square_sum(high_prod_q[n], low_prod_q[n]);
      end
      delta_abs_q[3] <= delta_abs_q[2];
      signed_re_q[3] <= signed_re_q[2];
      signed_im_q[3] <= signed_im_q[2];
    end
  end

  // stage 4
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      tag_q[3] <= tag_q[2];
      identity_q[3] <= identity_q[2];
      radius_q <= RadiusW'(square_q[0]) + (RadiusW'(square_q[1]) << 2) + (RadiusW'(square_q[2]) << 2);
      delta_abs_q[4] <= delta_abs_q[3];
      signed_re_q[4] <= signed_re_q[3];
      signed_im_q[4] <= signed_im_q[3];
    end
  end

  cfi_ecf_rsqrt #(
      .InW(RadiusW)
  ) u_radius_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[3]),
      .x_i    (radius_q),
      .valid_o(radius_valid),
      .mant_o (radius_mant),
      .exp_o  (radius_exp)
  );

  always_ff @(posedge clk_i) begin
    delta_abs_hold_q[0] <= delta_abs_q[4];
    signed_re_hold_q[0] <= signed_re_q[4];
    signed_im_hold_q[0] <= signed_im_q[4];
    tag_hold_q[0] <= tag_q[3];
    identity_hold_q[0] <= identity_q[3];
    for (int unsigned s = 1; s < RsqrtLatency; s++) begin
      delta_abs_hold_q[s] <= delta_abs_hold_q[s-1];
      signed_re_hold_q[s] <= signed_re_hold_q[s-1];
      signed_im_hold_q[s] <= signed_im_hold_q[s-1];
      tag_hold_q[s] <= tag_hold_q[s-1];
      identity_hold_q[s] <= identity_hold_q[s-1];
    end
  end

  // stage 15, |δ|·u and sign(δ)·h·u, k = -26 - eu
  assign radius_half = HalfW'(-radius_exp - ExpW'(MantW));

  always_ff @(posedge clk_i) begin
    if (radius_valid) begin
      angle_tag_q[0] <= tag_hold_q[RsqrtLatency-1];
      angle_identity_q[0] <= identity_hold_q[RsqrtLatency-1];
      angle_shift_q <= radius_half;
      cos_prod_q <= ProdW'(delta_abs_hold_q[RsqrtLatency-1]) * ProdW'(radius_mant);
      sin_re_prod_q <= ProdW'(signed_re_hold_q[RsqrtLatency-1]) * $signed(ProdW'(radius_mant));
      sin_im_prod_q <= ProdW'(signed_im_hold_q[RsqrtLatency-1]) * $signed(ProdW'(radius_mant));
    end
  end

  // stage 16, shift by k - 1, the factor 2 of sin 2θ rides on the shift
  assign shift_less = angle_shift_q == '0 ? '0 : angle_shift_q - 1'b1;

  always_ff @(posedge clk_i) begin
    if (angle_valid_q[0]) begin
      angle_tag_q[1] <= angle_tag_q[0];
      angle_identity_q[1] <= angle_identity_q[0];
      cos_shift_q <= cos_prod_q >> shift_less;
      sin_re_shift_q <= (sin_re_prod_q <<< 1) >>> shift_less;
      sin_im_shift_q <= (sin_im_prod_q <<< 1) >>> shift_less;
    end
  end

  // stage 17, rounding and 2(1 + cos 2θ)
  assign cos_round = (cos_shift_q + 1'b1) >> 1;
  assign sin_re_round = (sin_re_shift_q + 1'b1) >>> 1;
  assign sin_im_round = (sin_im_shift_q + 1'b1) >>> 1;
  assign cos2 = cos_round[AngleW-1:0];
  assign sin2_re = sin_re_round[AngleW-1:0];
  assign sin2_im = sin_im_round[AngleW-1:0];

  always_ff @(posedge clk_i) begin
    if (angle_valid_q[1]) begin
      angle_tag_q[2] <= angle_tag_q[1];
      angle_identity_q[2] <= angle_identity_q[1];
      cos2_q <= cos2;
      sin2_re_q <= sin2_re;
      sin2_im_q <= sin2_im;
      half_in_q <= (HalfAngleW'(1) << (AngleFrac + 1)) + (HalfAngleW'(cos2) << 1);
    end
  end

  cfi_ecf_rsqrt #(
      .InW(HalfAngleW)
  ) u_half_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(angle_valid_q[2]),
      .x_i    (half_in_q),
      .valid_o(half_valid),
      .mant_o (half_mant),
      .exp_o  (half_exp)
  );

  always_ff @(posedge clk_i) begin
    cos2_hold_q[0] <= cos2_q;
    sin2_re_hold_q[0] <= sin2_re_q;
    sin2_im_hold_q[0] <= sin2_im_q;
    tag_half_q[0] <= angle_tag_q[2];
    identity_half_q[0] <= angle_identity_q[2];
    for (int unsigned s = 1; s < RsqrtLatency; s++) begin
      cos2_hold_q[s] <= cos2_hold_q[s-1];
      sin2_re_hold_q[s] <= sin2_re_hold_q[s-1];
      sin2_im_hold_q[s] <= sin2_im_hold_q[s-1];
      tag_half_q[s] <= tag_half_q[s-1];
      identity_half_q[s] <= identity_half_q[s-1];
    end
  end

  // Stage 28, (1 + cos 2θ)·w and sin 2θ·w, the result shifts by 12 + k2 with k2 = 13 or 14. A whole
  // product of 28 x 26 bits does not fit the stage, so each is taken as the partial products of the low and
  // the high half of w, which stage 29 adds before the rounding.
  assign cos_base = (HalfProdW'(1) << AngleFrac) + HalfProdW'(cos2_hold_q[RsqrtLatency-1]);
  assign mant_low = HalfProdW'(half_mant[MantLowW-1:0]);
  assign mant_high = HalfProdW'(half_mant[MantW-1:MantLowW]);

  always_ff @(posedge clk_i) begin
    if (half_valid) begin
      out_tag_q <= tag_half_q[RsqrtLatency-1];
      out_identity_q <= identity_half_q[RsqrtLatency-1];
      out_long_q <= half_exp == -ExpW'(MantW + 14);
      cos_low_q <= cos_base * mant_low;
      cos_high_q <= cos_base * mant_high;
      sin_re_low_q <= HalfProdW'(sin2_re_hold_q[RsqrtLatency-1]) * $signed(mant_low);
      sin_re_high_q <= HalfProdW'(sin2_re_hold_q[RsqrtLatency-1]) * $signed(mant_high);
      sin_im_low_q <= HalfProdW'(sin2_im_hold_q[RsqrtLatency-1]) * $signed(mant_low);
      sin_im_high_q <= HalfProdW'(sin2_im_hold_q[RsqrtLatency-1]) * $signed(mant_high);
    end
  end

  // stage 29, sums of the partial products and rounding to s1.27
  assign cos_half = (cos_high_q << MantLowW) + cos_low_q;
  assign sin_re_half = (sin_re_high_q <<< MantLowW) + sin_re_low_q;
  assign sin_im_half = (sin_im_high_q <<< MantLowW) + sin_im_low_q;
  assign cos_long = out_long_q ? cos_half >> (HalfShift + 13) : cos_half >> (HalfShift + 12);
  assign sin_re_long = out_long_q ? sin_re_half >>> (HalfShift + 13) : sin_re_half >>> (HalfShift + 12);
  assign sin_im_long = out_long_q ? sin_im_half >>> (HalfShift + 13) : sin_im_half >>> (HalfShift + 12);

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      tag_o <= out_tag_q;
      if (out_identity_q) begin
        cos_o <= One;
        sin_re_o <= '0;
        sin_im_o <= '0;
      end else begin
        cos_o <= RotW'((cos_long + 1'b1) >> 1);
        sin_re_o <= RotW'((sin_re_long + 1'b1) >>> 1);
        sin_im_o <= RotW'((sin_im_long + 1'b1) >>> 1);
      end
    end
  end

  `CFI_ASSERT_KNOWN(AngleValidKnown, valid_o)
  `CFI_ASSERT_KNOWN(AngleInKnown,
                    valid_i ? {identity_i, diag_p_i, diag_q_i, off_re_i, off_im_i} : '0)
  `CFI_ASSERT_KNOWN(AngleOutKnown, valid_o ? {tag_o, cos_o, sin_re_o, sin_im_o} : '0)
  `CFI_ASSERT(AngleShiftRange,
              radius_valid && !identity_hold_q[RsqrtLatency-1] |-> radius_half >= HalfW'(1))
  `CFI_ASSERT(
      AngleHalfExponent,
      half_valid && !identity_half_q[RsqrtLatency-1] |-> half_exp == -ExpW'(MantW + 13) || half_exp == -ExpW'(MantW + 14))
  `CFI_ASSERT(AngleCosRange, valid_o |-> cos_o > RotW'(0) && cos_o <= One)

endmodule
