`include "cfi_assert.svh"

module cfi_das_lg_recip
  import cfi_das_pkg::*;
  import cfi_das_recip_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic signed [    CoordW-1:0] range_i,
    input logic        [    AlphaW-1:0] alpha_i,
    input logic        [HalfWidthW-1:0] half_width_min_i,

    output logic [ HalfWidthW-1:0] half_width_o,
    output logic [     RecipW-1:0] recip_o,
    output logic [RecipShiftW-1:0] recip_shift_o
);

  localparam int unsigned ProductW = AlphaW + CoordW;
  localparam int unsigned SplitW = 14;
  localparam int unsigned PartHighW = AlphaW + 1 + CoordW - SplitW;
  localparam int unsigned PartLowW = AlphaW + SplitW;
  localparam int unsigned ScaledW = ProductW - AlphaFrac;
  localparam int unsigned NormW = HalfWidthW;
  localparam int unsigned NormTop = NormW - 1;
  localparam int unsigned ErrorW = 31;
  localparam int unsigned CorrectionW = RecipSeedW + ErrorW;
  localparam int unsigned RemainderW = 31;
  localparam int unsigned Corrections = 5;
  localparam int unsigned SeedShift = 8;
  localparam int unsigned NewtonShift = 30;
  localparam logic [HalfWidthW-1:0] HalfWidthMax = '1;
  localparam int unsigned ErrorSplitW = 15;
  localparam int unsigned CorrectionHighW = RecipSeedW + 1 + ErrorW - ErrorSplitW;
  localparam int unsigned CorrectionLowW = RecipSeedW + ErrorSplitW;
  localparam int unsigned EstimateSumW = RecipSeedW + SeedShift + NewtonShift + 2;
  localparam int unsigned Segments = 2 ** RecipSeedIdxW;
  localparam int unsigned TailW = NormTop - RecipSeedIdxW;
  localparam int unsigned HeadTermW = ErrorW - TailW;

  // the error term of the leading one and seed index bits of Hn, a function of the index alone
  function automatic logic [Segments-1:0][HeadTermW-1:0] head_terms();
    for (int i = 0; i < Segments; i++) begin
      head_terms[i] = HeadTermW'(-((Segments + i) * int'(RecipSeed[i])));
    end
  endfunction

  localparam logic [Segments-1:0][HeadTermW-1:0] SeedHeadTerm = head_terms();

  // stage 1: alpha times the high and low parts of the range
  logic signed [PartHighW-1:0] part_high_q;
  logic [PartLowW-1:0] part_low_q;
  logic [HalfWidthW-1:0] half_width_min_q[1:2];

  // stage 2: alpha times range
  logic signed [ProductW-1:0] scaled_range_q;

  // stage 3: clamped half-width, carried to the output
  logic [HalfWidthW-1:0] half_width_q[3:10];

  // stage 4: normalized half-width
  logic [NormW-1:0] norm_q;
  logic [RecipShiftW-1:0] shift_q[4:9];

  // stage 5: seed, its negation and the head term of the error
  logic [TailW-1:0] tail5_q;
  logic [NormW-1:0] norm5_q;
  logic [RecipSeedW-1:0] seed_q;
  logic signed [RecipSeedW:0] seed_negated_q;
  logic [HeadTermW-1:0] head_term_q;

  // stage 6: seed error
  logic [NormW-1:0] norm6_q;
  logic [RecipSeedW-1:0] seed6_q;
  logic signed [ErrorW-1:0] seed_error_q;

  // stage 7: newton correction term, seed times the high and low parts of the error
  logic [NormW-1:0] norm7_q;
  logic [RecipSeedW-1:0] seed7_q;
  logic signed [CorrectionHighW-1:0] correction_high_q;
  logic [CorrectionLowW-1:0] correction_low_q;

  // stage 8: estimate
  logic [NormW-1:0] norm8_q;
  logic [RecipW-1:0] estimate_q;

  // stage 9: low bits of estimate times half-width, and the multiples of the half-width
  logic [RecipW-1:0] estimate9_q;
  logic [RemainderW-1:0] estimate_product_q;
  logic [RemainderW-1:0] multiple_q[1:Corrections];

  // stage 10: exact quotient
  logic [RecipW-1:0] recip_q;
  logic [RecipShiftW-1:0] recip_shift_q;

  logic signed [ScaledW-1:0] scaled;
  logic [HalfWidthW-1:0] half_width;
  logic [RecipShiftW-1:0] lead;
  logic [NormW-1:0] norm;
  logic [RecipSeedIdxW-1:0] seed_index;
  logic signed [CorrectionW-1:0] correction;
  logic [EstimateSumW-1:0] estimate_sum;
  logic [RecipW-1:0] estimate;
  logic [RemainderW-1:0] remainder;
  logic [2:0] step;

  // alpha times range in two parts, added in the next stage
  always_ff @(posedge clk_i) begin
    part_high_q <= $signed({1'b0, alpha_i}) * $signed(range_i[CoordW-1:SplitW]);
    part_low_q <= alpha_i * range_i[SplitW-1:0];
    half_width_min_q[1] <= half_width_min_i;
  end

  always_ff @(posedge clk_i) begin
    scaled_range_q <= (ProductW'(part_high_q) <<< SplitW) + $signed(ProductW'(part_low_q));
    half_width_min_q[2] <= half_width_min_q[1];
  end

  // clamp to [h_min, 2^27 - 1]
  assign scaled = ScaledW'(scaled_range_q >>> AlphaFrac);

  always_comb begin
    half_width = HalfWidthW'(scaled);
    if (scaled < ScaledW'($signed({1'b0, half_width_min_q[2]}))) begin
      half_width = half_width_min_q[2];
    end else if (scaled > ScaledW'($signed({1'b0, HalfWidthMax}))) begin
      half_width = HalfWidthMax;
    end
  end

  always_ff @(posedge clk_i) begin
    half_width_q[3] <= half_width;
    for (int s = 4; s <= 10; s++) begin
      half_width_q[s] <= half_width_q[s-1];
    end
  end

  // leading one and normalization
  always_comb begin
    lead = '0;
    for (int b = 0; b < NormW; b++) begin
      if (half_width_q[3][b]) begin
        lead = RecipShiftW'(b);
      end
    end
  end

  assign norm = half_width_q[3] << (NormTop - 32'(lead));

  always_ff @(posedge clk_i) begin
    norm_q <= norm;
    shift_q[4] <= lead;
    for (int s = 5; s <= 9; s++) begin
      shift_q[s] <= shift_q[s-1];
    end
  end

  // seed from the leading bits below the leading one
  assign seed_index = norm_q[NormTop-1-:RecipSeedIdxW];

  always_ff @(posedge clk_i) begin
    norm5_q <= norm_q;
    tail5_q <= norm_q[TailW-1:0];
    seed_q <= RecipSeed[seed_index];
    seed_negated_q <= -$signed({1'b0, RecipSeed[seed_index]});
    head_term_q <= SeedHeadTerm[seed_index];
  end

  // newton step: the error 2^38 - Hn * t wraps to 31 bits, where 2^38 is zero, so it is Hn times -t. The
  // leading one and the index bits of Hn give the head term from the table, and only the tail is multiplied.
  always_ff @(posedge clk_i) begin
    norm6_q <= norm5_q;
    seed6_q <= seed_q;
    seed_error_q <= (ErrorW'(head_term_q) << TailW) + ErrorW'($signed({1'b0, tail5_q}) * seed_negated_q);
  end

  always_ff @(posedge clk_i) begin
    norm7_q <= norm6_q;
    seed7_q <= seed6_q;
    correction_high_q <= $signed({1'b0, seed6_q}) * $signed(seed_error_q[ErrorW-1:ErrorSplitW]);
    correction_low_q <= seed6_q * seed_error_q[ErrorSplitW-1:0];
  end

  // q = t * 2^8 + ((t * E) >> 30), formed as (t * 2^38 + t * E) >> 30 in one sum
  assign correction = (CorrectionW'(correction_high_q) <<< ErrorSplitW) + $signed(CorrectionW'(correction_low_q));
  assign estimate_sum = (EstimateSumW'(seed7_q) << (SeedShift + NewtonShift)) + EstimateSumW'(correction);
  assign estimate = RecipW'(estimate_sum >> NewtonShift);

  always_ff @(posedge clk_i) begin
    norm8_q <= norm7_q;
    estimate_q <= estimate;
  end

  // 2^46 - estimate * Hn needs only the low bits, because the estimate is low by at most five; the multiples
  // of Hn are registered beside it, so the compares run in parallel
  always_ff @(posedge clk_i) begin
    estimate9_q <= estimate_q;
    estimate_product_q <= RemainderW'(estimate_q * norm8_q);
    multiple_q[1] <= RemainderW'(norm8_q);
    multiple_q[2] <= RemainderW'(norm8_q) << 1;
    multiple_q[3] <= RemainderW'(norm8_q) + (RemainderW'(norm8_q) << 1);
    multiple_q[4] <= RemainderW'(norm8_q) << 2;
    multiple_q[5] <= RemainderW'(norm8_q) + (RemainderW'(norm8_q) << 2);
  end

  assign remainder = -estimate_product_q;

  always_comb begin
    step = '0;
    for (int k = 1; k <= Corrections; k++) begin
      if (remainder >= multiple_q[k]) begin
        step = 3'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    recip_q <= estimate9_q + RecipW'(step);
    recip_shift_q <= shift_q[9];
  end

  assign half_width_o = half_width_q[10];
  assign recip_o = recip_q;
  assign recip_shift_o = recip_shift_q;

  `CFI_ASSERT(RecipStages, LgRecipLatency == 10)


endmodule
