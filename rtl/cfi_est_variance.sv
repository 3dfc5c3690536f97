`include "cfi_assert.svh"

// magnitude of r1 over r0 and the variance code, stages 6 to 21
module cfi_est_variance
  import cfi_pkg::*;
  import cfi_est_tables_pkg::*;
#(
    parameter  int unsigned Stages = 21,
    localparam int unsigned ShiftW = $clog2(SumW)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // each module checks only the stages it owns
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     Stages:1] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    MantW-1:0] mant_i,
    input  logic [   ShiftW-1:0] shift_i,
    input  logic                 zero_i,
    input  logic [SqrtBaseW-1:0] root_i,
    input  logic [    MantW-1:0] r0_mant_i,
    input  logic [   ShiftW-1:0] r0_shift_i,
    input  logic                 r0_zero_i,
    output logic [     VarW-1:0] variance_o
);

  localparam int unsigned DistanceW = ShiftW + 1;
  localparam int unsigned RatioShiftW = 6;
  localparam int unsigned RatioShiftBase = 15;
  localparam int unsigned DistanceMax = 19;
  localparam int unsigned MagProdW = MantW + SqrtBaseW;
  localparam int unsigned RootLowW = SqrtBaseW / 2;
  localparam int unsigned MagPartialW = MantW + SqrtBaseW - RootLowW;
  localparam int unsigned MagFrac = 15;
  localparam int unsigned MagW = 17;
  localparam int unsigned RatioProdW = MagW + RecipBaseW;
  localparam int unsigned RecipLowW = RecipBaseW / 2;
  localparam int unsigned PartialW = MagW + RecipBaseW - RecipLowW;
  localparam int unsigned RhoW = 20;
  localparam int unsigned LevelW = 30;
  localparam int unsigned LevelBias = 255 * (1 << 16) + (1 << 15);
  localparam logic signed [DistanceW-1:0] DistanceLimit = DistanceW'(DistanceMax);
  localparam logic signed [LevelW-17:0] LevelMax = (1 << VarW) - 1;

  typedef struct packed {
    logic r0_zero;
    logic r1_zero;
    logic above;
  } flags_t;

  // stage 6, exponent distance between r0 and the larger r1 component
  logic [ShiftW-1:0] s5_r0_shift_q;
  logic s5_r0_zero_q;
  logic signed [DistanceW-1:0] distance;
  logic [RatioShiftW-1:0] s6_ratio_shift_q;
  flags_t s6_flags_q;

  assign distance = DistanceW'(shift_i) - DistanceW'(s5_r0_shift_q);

  always_ff @(posedge clk_i) begin
    s5_r0_shift_q <= r0_shift_i;
    s5_r0_zero_q  <= r0_zero_i;
    if (distance > DistanceLimit) begin
      s6_ratio_shift_q <= RatioShiftW'(RatioShiftBase + DistanceMax);
    end else begin
      s6_ratio_shift_q <= RatioShiftW'(RatioShiftBase) + RatioShiftW'(distance);
    end
    s6_flags_q <= '{r0_zero: s5_r0_zero_q, r1_zero: zero_i, above: distance < 0};
  end

  // stage 15, magnitude partial products, split on the root for timing
  logic [MantW-1:0] s14_mant;
  logic [MagPartialW-1:0] s15_low_prod_q;
  logic [MagPartialW-1:0] s15_high_prod_q;

  cfi_est_delay #(
      .Width(MantW),
      .Depth(8)
  ) u_mant_delay (
      .clk_i (clk_i),
      .data_i(mant_i),
      .data_o(s14_mant)
  );

  always_ff @(posedge clk_i) begin
    s15_low_prod_q  <= s14_mant * root_i[RootLowW-1:0];
    s15_high_prod_q <= s14_mant * root_i[SqrtBaseW-1:RootLowW];
  end

  // stage 16, magnitude mantissa and the r0 reciprocal
  logic [MagProdW-1:0] mag_rounded;
  logic [MagW-1:0] s16_mag_q;
  logic [MantW-1:0] s13_r0_mant;
  logic [RecipBaseW-1:0] s16_r0_recip;

  assign mag_rounded = (MagProdW'(s15_high_prod_q) << RootLowW) + MagProdW'(s15_low_prod_q) +
                       MagProdW'(1 << (MagFrac - 1));

  always_ff @(posedge clk_i) begin
    s16_mag_q <= MagW'(mag_rounded >> MagFrac);
  end

  cfi_est_delay #(
      .Width(MantW),
      .Depth(9)
  ) u_r0_mant_delay (
      .clk_i (clk_i),
      .data_i(r0_mant_i),
      .data_o(s13_r0_mant)
  );

  cfi_est_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i[16]),
      .mant_i (s13_r0_mant),
      .recip_o(s16_r0_recip)
  );

  // stage 17, ratio partial products, split on the reciprocal for timing
  logic [RecipLowW-1:0] recip_low;
  logic [RecipBaseW-RecipLowW-1:0] recip_high;
  logic [PartialW-1:0] s17_low_prod_q;
  logic [PartialW-1:0] s17_high_prod_q;

  assign recip_low  = s16_r0_recip[RecipLowW-1:0];
  assign recip_high = s16_r0_recip[RecipBaseW-1:RecipLowW];

  always_ff @(posedge clk_i) begin
    s17_low_prod_q  <= s16_mag_q * recip_low;
    s17_high_prod_q <= s16_mag_q * recip_high;
  end

  // stage 18, ratio product
  logic [ RatioProdW-1:0] s18_ratio_prod_q;
  logic [RatioShiftW-1:0] s18_ratio_shift;

  always_ff @(posedge clk_i) begin
    s18_ratio_prod_q <= (RatioProdW'(s17_high_prod_q) << RecipLowW) + RatioProdW'(s17_low_prod_q);
  end

  cfi_est_delay #(
      .Width(RatioShiftW),
      .Depth(12)
  ) u_shift_delay (
      .clk_i (clk_i),
      .data_i(s6_ratio_shift_q),
      .data_o(s18_ratio_shift)
  );

  // stage 19, ratio in units of 2^-16, the rounding bit kept by the shift
  logic [RhoW-1:0] ratio_half;
  logic [RhoW-1:0] s19_rho_q;

  assign ratio_half = RhoW'(s18_ratio_prod_q >> s18_ratio_shift);

  always_ff @(posedge clk_i) begin
    s19_rho_q <= (ratio_half + RhoW'(1)) >> 1;
  end

  // stage 20, 255 * (2^16 - rho) + 2^15 as one three-input sum
  logic signed [LevelW-1:0] s20_level_q;

  always_ff @(posedge clk_i) begin
    s20_level_q <= LevelW'(LevelBias) + LevelW'(s19_rho_q) - (LevelW'(s19_rho_q) <<< 8);
  end

  // stage 21, code and special cases
  flags_t s20_flags;
  logic signed [LevelW-17:0] level_whole;

  cfi_est_delay #(
      .Width($bits(flags_t)),
      .Depth(14)
  ) u_flag_delay (
      .clk_i (clk_i),
      .data_i(s6_flags_q),
      .data_o(s20_flags)
  );

  assign level_whole = (LevelW - 16)'(s20_level_q >>> 16);

  always_ff @(posedge clk_i) begin
    if (s20_flags.r0_zero || s20_flags.above) begin
      variance_o <= '0;
    end else if (s20_flags.r1_zero) begin
      variance_o <= '1;
    end else if (level_whole < 0) begin
      variance_o <= '0;
    end else begin
      variance_o <= VarW'(level_whole);
    end
  end

  `CFI_ASSERT(VarMagRange, valid_i[16] && !$past(s6_flags_q.r1_zero, 10)
                           |-> s16_mag_q[MagW-1:15] != '0)
  // rho is never negative, so the level never passes 255.5 and needs no upper clamp
  `CFI_ASSERT(VarLevelMax, valid_i[21] |-> $past(level_whole) <= LevelMax)
  `CFI_ASSERT(VarZero, valid_i[21] && $past(s20_flags.r0_zero) |-> variance_o == '0)

endmodule
