`include "cfi_assert.svh"

module cfi_das_lane_apod
  import cfi_das_pkg::*;
#(
    localparam int unsigned Latency = 7
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          valid_i,
    input  logic                                                          page_i,
    input  logic signed [     CoordW-1:0]                                 element_s_i,
    input  logic signed [     CoordW-1:0]                                 center_i,
    input  logic        [ HalfWidthW-1:0]                                 half_width_i,
    input  logic        [     RecipW-1:0]                                 recip_i,
    input  logic        [RecipShiftW-1:0]                                 recip_shift_i,
    input  logic        [      Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_i,
    output logic        [    WeightW-1:0]                                 weight_o,
    output logic                                                          aperture_o
);

  localparam int unsigned OffsetMagW = CoordW;
  localparam int unsigned SplitW = OffsetMagW / 2;
  localparam int unsigned PartW = SplitW + RecipW;
  localparam int unsigned ProductW = OffsetMagW + RecipW;
  localparam int unsigned ShiftAmountW = RecipShiftW + 1;
  localparam int unsigned ShiftBias = 4;
  localparam int unsigned SlopeW = WindowW + 1;
  localparam int unsigned FracW = WindowFracW;
  localparam int unsigned SlopeProdW = SlopeW + FracW + 1;

  logic [OffsetMagW-1:0] offset_q;
  logic [HalfWidthW-1:0] half_width_q;
  logic [RecipW-1:0] recip_q;
  logic [ShiftAmountW-1:0] shift1_q;
  logic [ShiftAmountW-1:0] shift2_q;
  logic [ShiftAmountW-1:0] shift3_q;
  logic [PartW-1:0] part_high_q;
  logic [PartW-1:0] part_low_q;
  logic [ProductW-1:0] product_q;
  logic [OffsetW-1:0] normalized_q;
  logic page_q[1:4];
  logic aperture_q[2:Latency];
  logic [WindowW-1:0] base_q[5:6];
  logic [WindowW-1:0] upper_q[5:6];
  logic [Latency:1] valid_q;
  logic [WindowW-1:0] segment_low_q;
  logic [WindowW-1:0] segment_high_q;
  logic signed [SlopeW-1:0] slope_q;
  logic [FracW-1:0] frac_q;
  logic signed [SlopeProdW-FracW-1:0] correction_q;
  logic [WeightW-1:0] weight_q;

  logic signed [CoordW:0] ahead;
  logic [OffsetMagW-1:0] behind;
  logic [ProductW-1:0] shifted;
  logic [WindowIdxW-1:0] segment;
  logic [WindowW-1:0] lower;
  logic [WindowW-1:0] upper;
  logic signed [SlopeProdW-1:0] slope_prod;

  // offset from the aperture centre, both signs formed side by side
  assign ahead  = (CoordW + 1)'(element_s_i) - (CoordW + 1)'(center_i);
  assign behind = center_i - element_s_i;

  always_ff @(posedge clk_i) begin
    offset_q <= ahead[CoordW] ? behind : OffsetMagW'(ahead);
    half_width_q <= half_width_i;
    recip_q <= recip_i;
    shift1_q <= ShiftAmountW'(recip_shift_i) + ShiftAmountW'(ShiftBias);
    page_q[1] <= page_i;
  end

  // offset times the reciprocal mantissa in two halves, and the aperture from the exact half-width
  always_ff @(posedge clk_i) begin
    part_high_q <= offset_q[OffsetMagW-1:SplitW] * recip_q;
    part_low_q <= offset_q[SplitW-1:0] * recip_q;
    aperture_q[2] <= offset_q < OffsetMagW'(half_width_q);
    shift2_q <= shift1_q;
    page_q[2] <= page_q[1];
  end

  always_ff @(posedge clk_i) begin
    product_q <= (ProductW'(part_high_q) << SplitW) + ProductW'(part_low_q);
    aperture_q[3] <= aperture_q[2];
    shift3_q <= shift2_q;
    page_q[3] <= page_q[2];
  end

  // normalized offset, below one inside the aperture
  assign shifted = product_q >> shift3_q;

  always_ff @(posedge clk_i) begin
    normalized_q <= shifted[OffsetW-1:0];
    aperture_q[4] <= aperture_q[3];
    page_q[4] <= page_q[3];
  end

  // window segment and its slope
  assign segment = normalized_q[OffsetW-1:FracW];
  assign lower   = window_i[page_q[4]][segment];
  assign upper   = window_i[page_q[4]][(WindowIdxW+1)'(segment)+1];

  always_ff @(posedge clk_i) begin
    base_q[5] <= lower;
    upper_q[5] <= upper;
    slope_q <= $signed({1'b0, upper}) - $signed({1'b0, lower});
    frac_q <= normalized_q[FracW-1:0];
    aperture_q[5] <= aperture_q[4];
  end

  // slope times the fraction, kept from 2^-11 up
  assign slope_prod = slope_q * $signed({1'b0, frac_q});

  always_ff @(posedge clk_i) begin
    correction_q <= (SlopeProdW - FracW)'(slope_prod >>> FracW);
    base_q[6] <= base_q[5];
    upper_q[6] <= upper_q[5];
    aperture_q[6] <= aperture_q[5];
  end

  // interpolated weight
  always_ff @(posedge clk_i) begin
    weight_q <= WeightW'($signed({1'b0, base_q[6]}) + correction_q);
    aperture_q[Latency] <= aperture_q[6];
  end

  // valid bits for the checks only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    segment_low_q  <= base_q[6];
    segment_high_q <= upper_q[6];
  end

  assign weight_o   = weight_q;
  assign aperture_o = aperture_q[Latency];

  `CFI_ASSERT(ApodOffsetBelowOne, valid_q[3] && aperture_q[3] |-> ~|shifted[ProductW-1:OffsetW])
  `CFI_ASSERT(
      ApodWeightInSegment,
      valid_q[Latency] && aperture_q[Latency] |-> (weight_q >= segment_low_q || weight_q >= segment_high_q) && (weight_q <= segment_low_q || weight_q <= segment_high_q))

endmodule
