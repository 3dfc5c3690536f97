`include "cfi_assert.svh"

// normalised r0 and the log power code, stages 2 to 9
module cfi_est_power
  import cfi_pkg::*;
  import cfi_est_tables_pkg::*;
#(
    parameter  int unsigned Stages = 21,
    localparam int unsigned ShiftW = $clog2(SumW)
) (
    // each module checks only the stages it owns
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  Stages:1] valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [  SumW-1:0] r0_i,
    input  logic [  EnsW-1:0] ensemble_i,
    input  logic [  TapW-1:0] taps_i,
    output logic [ MantW-1:0] mant_o,
    output logic [ShiftW-1:0] shift_o,
    output logic              zero_o,
    output logic [PowerW-1:0] power_o
);

  localparam int unsigned FracW = MantW - 1 - Log2SegW;
  localparam int unsigned ProdW = Log2SlopeW + FracW;
  localparam int unsigned LogSumW = LogCountW + 1;
  localparam int unsigned FineW = Log2BaseW + 1;
  localparam int unsigned CodeW = 20;
  // code 0 sits at a mean power of 2^-10 LSB^2, AcfFrac - 10 octaves above the input unit
  localparam int unsigned CodeZeroLog = 10;
  localparam int ExponentMax = SumW - 1 - (AcfFrac - CodeZeroLog);
  localparam logic signed [CodeW-9:0] CodeMin = 1;
  localparam logic signed [CodeW-9:0] CodeMax = (1 << PowerW) - 1;

  // stages 2 and 3, leading zeros and the count logarithms
  logic [ShiftW-1:0] s3_shift;
  logic s3_zero;
  logic [SumW-1:0] s2_r0_q;
  logic [SumW-1:0] s3_r0_q;
  logic [LogCountW-1:0] s2_log_ensemble_q;
  logic [LogCountW-1:0] s2_log_taps_q;
  logic [LogSumW-1:0] s3_log_sum_q;

  cfi_est_lzc #(
      .Width(SumW)
  ) u_lzc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i[3]),
      .value_i(r0_i),
      .count_o(s3_shift),
      .zero_o (s3_zero)
  );

  always_ff @(posedge clk_i) begin
    s2_r0_q <= r0_i;
    s3_r0_q <= s2_r0_q;
    s2_log_ensemble_q <= LogCount[ensemble_i];
    s2_log_taps_q <= LogCount[taps_i];
    s3_log_sum_q <= LogSumW'(s2_log_ensemble_q) + LogSumW'(s2_log_taps_q);
  end

  // stage 4, mantissa
  logic [MantW-1:0] r0_norm;
  logic [MantW-1:0] s4_mant_q;
  logic [ShiftW-1:0] s4_shift_q;
  logic s4_zero_q;
  logic [LogSumW-1:0] s4_log_sum_q;

  assign r0_norm = MantW'((s3_r0_q << s3_shift) >> (SumW - MantW));

  always_ff @(posedge clk_i) begin
    s4_mant_q <= r0_norm;
    s4_shift_q <= s3_shift;
    s4_zero_q <= s3_zero;
    s4_log_sum_q <= s3_log_sum_q;
  end

  // stage 5, log table read
  logic [Log2SegW-1:0] segment;
  logic [Log2BaseW-1:0] s5_base_q;
  logic [Log2SlopeW-1:0] s5_slope_q;
  logic [FracW-1:0] s5_frac_q;

  assign segment = s4_mant_q[MantW-2-:Log2SegW];

  always_ff @(posedge clk_i) begin
    s5_base_q  <= Log2Base[segment];
    s5_slope_q <= Log2Slope[segment];
    s5_frac_q  <= s4_mant_q[FracW-1:0];
  end

  // stage 6, slope product
  logic [Log2BaseW-1:0] s6_base_q;
  logic [ProdW-1:0] s6_prod_q;

  always_ff @(posedge clk_i) begin
    s6_base_q <= s5_base_q;
    s6_prod_q <= s5_slope_q * s5_frac_q;
  end

  // stage 7, interpolated fraction of the logarithm
  logic [ProdW-1:0] prod_rounded;
  logic [FineW-1:0] s7_fine_q;

  assign prod_rounded = s6_prod_q + ProdW'(1 << (FracW - 1));

  always_ff @(posedge clk_i) begin
    s7_fine_q <= FineW'(s6_base_q) + FineW'(prod_rounded >> FracW);
  end

  // exponent and count terms follow the mantissa
  logic [ShiftW-1:0] s7_shift;
  logic s8_zero;
  logic [LogSumW-1:0] s7_log_sum;

  cfi_est_delay #(
      .Width(ShiftW + LogSumW),
      .Depth(3)
  ) u_term_delay (
      .clk_i (clk_i),
      .data_i({s4_shift_q, s4_log_sum_q}),
      .data_o({s7_shift, s7_log_sum})
  );

  cfi_est_delay #(
      .Width(1),
      .Depth(4)
  ) u_zero_delay (
      .clk_i (clk_i),
      .data_i(s4_zero_q),
      .data_o(s8_zero)
  );

  // stage 8, code in units of 2^-8
  logic signed [CodeW-1:0] exponent_term;
  logic signed [CodeW-1:0] s8_code_q;

  assign exponent_term = (CodeW'(ExponentMax) - CodeW'(s7_shift)) <<< 12;

  always_ff @(posedge clk_i) begin
    s8_code_q <= exponent_term + CodeW'(s7_fine_q) - CodeW'(s7_log_sum);
  end

  // stage 9, rounded and clamped code
  logic signed [CodeW-9:0] code_whole;

  assign code_whole = (CodeW - 8)'((s8_code_q + CodeW'(128)) >>> 8);

  always_ff @(posedge clk_i) begin
    if (s8_zero) begin
      power_o <= '0;
    end else if (code_whole < CodeMin) begin
      power_o <= PowerW'(CodeMin);
    end else begin
      power_o <= PowerW'(code_whole);
    end
  end

  assign mant_o  = s4_mant_q;
  assign shift_o = s4_shift_q;
  assign zero_o  = s4_zero_q;

  `CFI_ASSERT(PowerNormalised, valid_i[4] && !s4_zero_q |-> s4_mant_q[MantW-1])
  // the exponent term tops out at 58, so the code never passes 944 and needs no upper clamp
  `CFI_ASSERT(PowerCodeMax, valid_i[9] |-> $past(code_whole) <= CodeMax)
  `CFI_ASSERT(PowerZero, valid_i[9] |-> (power_o == '0) == $past(s8_zero))

endmodule
