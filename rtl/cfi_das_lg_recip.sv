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
  localparam int unsigned ScaledW = ProductW - AlphaFrac;
  localparam int unsigned NormW = HalfWidthW;
  localparam int unsigned NormTop = NormW - 1;
  localparam int unsigned SeedProductW = NormW + RecipSeedW;
  localparam int unsigned SeedExp = 38;
  localparam int unsigned ErrorW = 31;
  localparam int unsigned CorrectionW = RecipSeedW + ErrorW;
  localparam int unsigned RemainderW = 31;
  localparam int unsigned Corrections = 5;
  localparam int unsigned SeedShift = 8;
  localparam int unsigned NewtonShift = 30;
  localparam logic [HalfWidthW-1:0] HalfWidthMax = '1;

  // stage 1: alpha times range
  logic signed [ProductW-1:0] scaled_range_q;
  logic [HalfWidthW-1:0] half_width_min_q;

  // stage 2: clamped half-width, carried to the output
  logic [HalfWidthW-1:0] half_width_q[2:8];

  // stage 3: normalized half-width
  logic [NormW-1:0] norm_q;
  logic [RecipShiftW-1:0] shift_q[3:7];

  // stage 4: seed and its product
  logic [NormW-1:0] norm4_q;
  logic [RecipSeedW-1:0] seed_q;
  logic [SeedProductW-1:0] seed_product_q;

  // stage 5: newton correction term
  logic [NormW-1:0] norm5_q;
  logic [RecipSeedW-1:0] seed5_q;
  logic signed [CorrectionW-1:0] correction_q;

  // stage 6: estimate
  logic [NormW-1:0] norm6_q;
  logic [RecipW-1:0] estimate_q;

  // stage 7: low bits of estimate times half-width
  logic [NormW-1:0] norm7_q;
  logic [RecipW-1:0] estimate7_q;
  logic [RemainderW-1:0] estimate_product_q;

  // stage 8: exact quotient
  logic [RecipW-1:0] recip_q;
  logic [RecipShiftW-1:0] recip_shift_q;

  logic signed [ScaledW-1:0] scaled;
  logic [HalfWidthW-1:0] half_width;
  logic [RecipShiftW-1:0] lead;
  logic [NormW-1:0] norm;
  logic [RecipSeedIdxW-1:0] seed_index;
  logic signed [ErrorW-1:0] seed_error;
  logic [RecipW-1:0] estimate;
  logic [RemainderW-1:0] remainder;
  logic [RemainderW-1:0] multiple[Corrections+1];
  logic [2:0] step;

  always_ff @(posedge clk_i) begin
    scaled_range_q   <= $signed({1'b0, alpha_i}) * range_i;
    half_width_min_q <= half_width_min_i;
  end

  // clamp to [h_min, 2^27 - 1]
  assign scaled = ScaledW'(scaled_range_q >>> AlphaFrac);

  always_comb begin
    half_width = HalfWidthW'(scaled);
    if (scaled < ScaledW'($signed({1'b0, half_width_min_q}))) begin
      half_width = half_width_min_q;
    end else if (scaled > ScaledW'($signed({1'b0, HalfWidthMax}))) begin
      half_width = HalfWidthMax;
    end
  end

  always_ff @(posedge clk_i) begin
    half_width_q[2] <= half_width;
    for (int s = 3; s <= 8; s++) begin
      half_width_q[s] <= half_width_q[s-1];
    end
  end

  // leading one and normalization
  always_comb begin
    lead = '0;
    for (int b = 0; b < NormW; b++) begin
      if (half_width_q[2][b]) begin
        lead = RecipShiftW'(b);
      end
    end
  end

  assign norm = half_width_q[2] << (NormTop - 32'(lead));

  always_ff @(posedge clk_i) begin
    norm_q <= norm;
    shift_q[3] <= lead;
    for (int s = 4; s <= 7; s++) begin
      shift_q[s] <= shift_q[s-1];
    end
  end

  // seed from the leading bits below the leading one
  assign seed_index = norm_q[NormTop-1-:RecipSeedIdxW];

  always_ff @(posedge clk_i) begin
    norm4_q <= norm_q;
    seed_q <= RecipSeed[seed_index];
    seed_product_q <= norm_q * RecipSeed[seed_index];
  end

  // newton step, seed times 2^38 minus its product
  assign seed_error = ErrorW'(((SeedProductW + 1)'(1) << SeedExp) - (SeedProductW + 1)'(seed_product_q));

  always_ff @(posedge clk_i) begin
    norm5_q <= norm4_q;
    seed5_q <= seed_q;
    correction_q <= $signed({1'b0, seed_q}) * seed_error;
  end

  assign estimate = (RecipW'(seed5_q) << SeedShift) + RecipW'(correction_q >>> NewtonShift);

  always_ff @(posedge clk_i) begin
    norm6_q <= norm5_q;
    estimate_q <= estimate;
  end

  // 2^46 - estimate * Hn needs only the low bits, because the estimate is low by at most five
  always_ff @(posedge clk_i) begin
    norm7_q <= norm6_q;
    estimate7_q <= estimate_q;
    estimate_product_q <= RemainderW'(estimate_q * norm6_q);
  end

  assign remainder   = -estimate_product_q;

  // multiples of Hn side by side, so the compares run in parallel
  assign multiple[0] = '0;
  assign multiple[1] = RemainderW'(norm7_q);
  assign multiple[2] = RemainderW'(norm7_q) << 1;
  assign multiple[3] = RemainderW'(norm7_q) + (RemainderW'(norm7_q) << 1);
  assign multiple[4] = RemainderW'(norm7_q) << 2;
  assign multiple[5] = RemainderW'(norm7_q) + (RemainderW'(norm7_q) << 2);

  always_comb begin
    step = '0;
    for (int k = 1; k <= Corrections; k++) begin
      if (remainder >= multiple[k]) begin
        step = 3'(k);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    recip_q <= estimate7_q + RecipW'(step);
    recip_shift_q <= shift_q[7];
  end

  assign half_width_o = half_width_q[8];
  assign recip_o = recip_q;
  assign recip_shift_o = recip_shift_q;

  `CFI_ASSERT(RecipStages, LgRecipLatency == 8)


endmodule
