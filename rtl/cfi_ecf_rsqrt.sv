`include "cfi_assert.svh"

module cfi_ecf_rsqrt
  import cfi_ecf_rsqrt_table_pkg::*;
#(
    parameter  int unsigned InW     = 66,
    localparam int unsigned MantW   = 26,
    localparam int unsigned ExpW    = 8,
    localparam int unsigned Latency = 10
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic        [  InW-1:0] x_i,
    output logic                    valid_o,
    output logic        [MantW-1:0] mant_o,
    output logic signed [ ExpW-1:0] exp_o
);

  localparam int unsigned HalfW = 6;
  localparam int unsigned NormW = 32;
  localparam int unsigned NormFrac = 30;
  localparam int unsigned PadW = InW + NormFrac;
  localparam int unsigned SegmentLowW = 6;
  localparam int unsigned FracW = 16;
  localparam int unsigned FracLsb = 8;
  localparam int unsigned SeedW = RsqrtBaseW;
  localparam int unsigned SlopeProdW = RsqrtSlopeW + FracW;
  localparam int unsigned SquareW = 29;
  localparam int unsigned SquareShift = 20;
  localparam int unsigned SquareSplit = 15;
  localparam int unsigned ProdShift = 30;
  localparam int unsigned StepW = 30;
  localparam int unsigned StepProdW = SeedW + StepW;
  localparam int unsigned OutShift = 27;
  localparam logic [StepW-1:0] Three = StepW'(3) << 28;
  localparam logic [MantW-1:0] MantMin = MantW'(1) << (MantW - 1);
  localparam logic [MantW-1:0] MantMax = '1;

  logic [Latency-1:0] valid_q;

  // per-stage state
  logic [InW-1:0] x_q;
  logic [HalfW-1:0] half_q[Latency];
  logic zero_q[Latency];
  logic [NormW-1:0] norm_q[2:6];
  logic [SeedW-1:0] base_q;
  logic [RsqrtSlopeW-1:0] slope_q;
  logic [FracW-1:0] frac_q;
  logic [SeedW-1:0] base_d_q;
  logic [SlopeProdW-1:0] slope_prod_q;
  logic [SeedW-1:0] seed_q[5:8];
  logic [SquareW-1:0] square_q;
  logic [NormW+SquareW-SquareSplit-1:0] prod_high_q;
  logic [NormW+SquareSplit-1:0] prod_low_q;
  logic [StepW-1:0] step_q;
  logic [StepProdW-1:0] step_prod_q;

  logic [HalfW-1:0] half;
  logic [PadW-1:0] padded;
  logic [SegmentLowW-1:0] segment_low;
  logic [2*SeedW-1:0] seed_square;
  logic [NormW+SquareW-1:0] norm_square;
  logic [StepW-1:0] prod;
  logic [StepProdW-OutShift:0] mant_wide;

  function automatic logic [HalfW-1:0] half_length(logic [InW-1:0] value);
    logic [HalfW-1:0] result;
    result = '0;
    for (int unsigned b = 0; b < InW; b++) begin
      if (value[b]) begin
        result = HalfW'(b >> 1);
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  // leading one, k = floor((len(x) - 1) / 2)
  assign half = half_length(x_i);

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q <= x_i;
      half_q[0] <= half;
      zero_q[0] <= ~|x_i;
    end
  end

  // normalizing shift, M = floor(x * 2^(30 - 2k))
  assign padded = {x_q, NormFrac'(0)};

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      norm_q[2] <= NormW'(padded >> {half_q[0], 1'b0});
      half_q[1] <= half_q[0];
      zero_q[1] <= zero_q[0];
    end
  end

  // table read, segment M[31:24] - 64 from the two top bits of M
  assign segment_low = norm_q[2][NormW-3-:SegmentLowW];

  // each read names its top bits as a constant so that no index can pass entry 191, and x = 0 reads segment 0
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      case (norm_q[2][NormW-1-:2])
        2'b10: begin
          base_q  <= RsqrtBase[{2'd1, segment_low}];
          slope_q <= RsqrtSlope[{2'd1, segment_low}];
        end
        2'b11: begin
          base_q  <= RsqrtBase[{2'd2, segment_low}];
          slope_q <= RsqrtSlope[{2'd2, segment_low}];
        end
        default: begin
          base_q  <= RsqrtBase[{2'd0, segment_low}];
          slope_q <= RsqrtSlope[{2'd0, segment_low}];
        end
      endcase
      frac_q <= norm_q[2][FracLsb+:FracW];
      norm_q[3] <= norm_q[2];
      half_q[2] <= half_q[1];
      zero_q[2] <= zero_q[1];
    end
  end

  // slope product
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      slope_prod_q <= slope_q * frac_q;
      base_d_q <= base_q;
      norm_q[4] <= norm_q[3];
      half_q[3] <= half_q[2];
      zero_q[3] <= zero_q[2];
    end
  end

  // seed
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      seed_q[5] <= base_d_q - SeedW'((slope_prod_q + SlopeProdW'(1 << (FracW - 1))) >> FracW);
      norm_q[5] <= norm_q[4];
      half_q[4] <= half_q[3];
      zero_q[4] <= zero_q[3];
    end
  end

  // newton step, y0^2
  assign seed_square = seed_q[5] * seed_q[5] + (2 * SeedW)'(1 << (SquareShift - 1));

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      square_q  <= SquareW'(seed_square >> SquareShift);
      seed_q[6] <= seed_q[5];
      norm_q[6] <= norm_q[5];
      half_q[5] <= half_q[4];
      zero_q[5] <= zero_q[4];
    end
  end

  // newton step, m * y0^2 as two partial products, because one 32 x 29 product and its rounding do not fit
  // a cycle
  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      prod_high_q <= norm_q[6] * square_q[SquareW-1:SquareSplit];
      prod_low_q  <= norm_q[6] * square_q[SquareSplit-1:0];
      seed_q[7]   <= seed_q[6];
      half_q[6]   <= half_q[5];
      zero_q[6]   <= zero_q[5];
    end
  end

  // newton step, 3 - m * y0^2
  assign norm_square = ((NormW + SquareW)'(prod_high_q) << SquareSplit) + (NormW + SquareW)'(prod_low_q)
      + (NormW + SquareW)'(1 << (ProdShift - 1));
  assign prod = StepW'(norm_square >> ProdShift);

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      step_q <= Three - prod;
      seed_q[8] <= seed_q[7];
      half_q[7] <= half_q[6];
      zero_q[7] <= zero_q[6];
    end
  end

  // newton step, y0 * (3 - m * y0^2)
  always_ff @(posedge clk_i) begin
    if (valid_q[7]) begin
      step_prod_q <= seed_q[8] * step_q;
      half_q[8]   <= half_q[7];
      zero_q[8]   <= zero_q[7];
    end
  end

  // rounding and clamp
  assign mant_wide = (StepProdW - OutShift + 1)'((step_prod_q + StepProdW'(1 << (OutShift - 1))) >> OutShift);

  always_ff @(posedge clk_i) begin
    if (valid_q[8]) begin
      if (zero_q[8]) begin
        mant_o <= '0;
        exp_o  <= '0;
      end else begin
        // the newton step never falls below 2^25, so only the top is clamped
        if (mant_wide > (StepProdW - OutShift + 1)'(MantMax)) begin
          mant_o <= MantMax;
        end else begin
          mant_o <= MantW'(mant_wide);
        end
        exp_o <= -ExpW'(MantW) - ExpW'(half_q[8]);
      end
    end
  end

  assign valid_o = valid_q[Latency-1];

  `CFI_ASSERT_KNOWN(RsqrtValidKnown, valid_o)
  `CFI_ASSERT_KNOWN(RsqrtInKnown, valid_i ? x_i : '0)
  `CFI_ASSERT_KNOWN(RsqrtOutKnown, valid_o ? {mant_o, exp_o} : '0)
  `CFI_ASSERT(RsqrtMantRange, valid_o |-> mant_o == '0 || mant_o >= MantMin)
  `CFI_ASSERT(RsqrtExpRange, valid_o && mant_o != '0 |-> exp_o < -ExpW'(MantW - 1))

endmodule
