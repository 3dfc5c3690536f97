`include "cfi_assert.svh"

module cfi_das_lane_rotate
  import cfi_das_pkg::*;
#(
    localparam int unsigned Latency = 4 + CordicIters / 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [   TauW-1:0] tau_i,
    input  logic        [   RhoW-1:0] rho_i,
    input  logic        [ PhaseW-1:0] psi_i,
    input  cfi_das_iq_t               sample_i,
    input  cfi_das_iq_t               next_i,
    output logic signed [CordicW-1:0] re_o,
    output logic signed [CordicW-1:0] im_o
);

  localparam int unsigned SampleDiffW = SampleW + 1;
  localparam int unsigned FracW = TauFrac;
  localparam int unsigned ProdW = SampleDiffW + FracW;
  localparam int unsigned InterpSumW = SampleW + FracW + 1;
  localparam int unsigned RoundBits = FracW - InterpFrac;

  // tau times rho is needed modulo 2^44 only, so the high partial products are cut short
  localparam int unsigned PhaseProdW = 44;
  localparam int unsigned PhaseLsb = PhaseProdW - PhaseW;
  localparam int unsigned TauSplit = 15;
  localparam int unsigned RhoSplit = 16;
  localparam int unsigned TauHighW = TauW - TauSplit;
  localparam int unsigned RhoHighW = RhoW - RhoSplit;
  localparam int unsigned HighHighW = PhaseProdW - TauSplit - RhoSplit;
  localparam int unsigned HighLowW = PhaseProdW - TauSplit;
  localparam int unsigned LowHighW = PhaseProdW - RhoSplit;
  localparam int unsigned LowLowW = TauSplit + RhoSplit;
  localparam int unsigned CordicStages = CordicIters / 2;
  localparam int unsigned QuadrantW = 2;
  localparam int unsigned ResidualW = PhaseW - QuadrantW;
  localparam int unsigned AngleShift = AngleW - PhaseW;

  typedef struct packed {
    logic signed [CordicW-1:0] x;
    logic signed [CordicW-1:0] y;
    logic signed [AngleW-1:0]  z;
  } vector_t;

  // interpolation
  logic signed [SampleW-1:0] base1_re_q;
  logic signed [SampleW-1:0] base1_im_q;
  logic signed [SampleDiffW-1:0] diff_re_q;
  logic signed [SampleDiffW-1:0] diff_im_q;
  logic [FracW-1:0] frac_q;
  logic signed [SampleW-1:0] base2_re_q;
  logic signed [SampleW-1:0] base2_im_q;
  logic signed [ProdW-1:0] prod_re_q;
  logic signed [ProdW-1:0] prod_im_q;
  logic signed [InterpW-1:0] interp_re_q;
  logic signed [InterpW-1:0] interp_im_q;

  // phase
  logic [HighHighW-1:0] high_high_q;
  logic [HighLowW-1:0] high_low_q;
  logic [LowHighW-1:0] low_high_q;
  logic [LowLowW-1:0] low_low_q;
  logic signed [TauHighW+RhoHighW:0] high_high;
  logic signed [TauHighW+RhoSplit:0] high_low;
  logic [TauSplit+RhoHighW-1:0] low_high;
  logic [PhaseW-1:0] psi_q;
  logic [PhaseW-1:0] phase2_q;
  logic [PhaseW-1:0] phase3_q;

  vector_t vector[CordicStages+1];

  logic signed [InterpSumW-1:0] sum_re;
  logic signed [InterpSumW-1:0] sum_im;
  logic [PhaseProdW-1:0] phase_sum;
  logic signed [InterpW:0] wide_re;
  logic signed [InterpW:0] wide_im;
  logic [QuadrantW-1:0] quadrant;

  // sample differences
  always_ff @(posedge clk_i) begin
    base1_re_q <= sample_i.i;
    base1_im_q <= sample_i.q;
    diff_re_q <= SampleDiffW'(next_i.i) - SampleDiffW'(sample_i.i);
    diff_im_q <= SampleDiffW'(next_i.q) - SampleDiffW'(sample_i.q);
    frac_q <= tau_i[FracW-1:0];
  end

  always_ff @(posedge clk_i) begin
    prod_re_q  <= diff_re_q * $signed({1'b0, frac_q});
    prod_im_q  <= diff_im_q * $signed({1'b0, frac_q});
    base2_re_q <= base1_re_q;
    base2_im_q <= base1_im_q;
  end

  // interpolated sample, rounded half up
  assign sum_re = (InterpSumW'(base2_re_q) <<< FracW) + InterpSumW'(prod_re_q) + InterpSumW'(1 << (RoundBits - 1));
  assign sum_im = (InterpSumW'(base2_im_q) <<< FracW) + InterpSumW'(prod_im_q) + InterpSumW'(1 << (RoundBits - 1));

  always_ff @(posedge clk_i) begin
    interp_re_q <= InterpW'(sum_re >>> RoundBits);
    interp_im_q <= InterpW'(sum_im >>> RoundBits);
  end

  // phase partial products
  assign high_high = $signed(tau_i[TauW-1:TauSplit]) * $signed({1'b0, rho_i[RhoW-1:RhoSplit]});
  assign high_low  = $signed(tau_i[TauW-1:TauSplit]) * $signed({1'b0, rho_i[RhoSplit-1:0]});
  assign low_high  = tau_i[TauSplit-1:0] * rho_i[RhoW-1:RhoSplit];

  always_ff @(posedge clk_i) begin
    high_high_q <= high_high[HighHighW-1:0];
    high_low_q <= high_low[HighLowW-1:0];
    low_high_q <= low_high[LowHighW-1:0];
    low_low_q <= tau_i[TauSplit-1:0] * rho_i[RhoSplit-1:0];
    psi_q <= psi_i;
  end

  // phase, bits 43:24 of tau times rho less the reference phase
  assign phase_sum = (PhaseProdW'(high_high_q) << (TauSplit + RhoSplit))
      + (PhaseProdW'(high_low_q) << TauSplit)
      + (PhaseProdW'(low_high_q) << RhoSplit)
      + PhaseProdW'(low_low_q)
      - (PhaseProdW'(psi_q) << PhaseLsb);

  always_ff @(posedge clk_i) begin
    phase2_q <= PhaseW'(phase_sum >> PhaseLsb);
    phase3_q <= phase2_q;
  end

  // quadrant step
  assign quadrant = phase3_q[PhaseW-1:ResidualW];
  assign wide_re  = (InterpW + 1)'(interp_re_q);
  assign wide_im  = (InterpW + 1)'(interp_im_q);

  always_ff @(posedge clk_i) begin
    case (quadrant)
      2'd0: begin
        vector[0].x <= CordicW'(wide_re) <<< 2;
        vector[0].y <= CordicW'(wide_im) <<< 2;
      end
      2'd1: begin
        vector[0].x <= CordicW'(-wide_im) <<< 2;
        vector[0].y <= CordicW'(wide_re) <<< 2;
      end
      2'd2: begin
        vector[0].x <= CordicW'(-wide_re) <<< 2;
        vector[0].y <= CordicW'(-wide_im) <<< 2;
      end
      default: begin
        vector[0].x <= CordicW'(wide_im) <<< 2;
        vector[0].y <= CordicW'(-wide_re) <<< 2;
      end
    endcase
    vector[0].z <= AngleW'({phase3_q[ResidualW-1:0], AngleShift'(0)});
  end

  // iterations, two a stage
  for (genvar stage = 0; stage < CordicStages; stage++) begin : gen_iter
    localparam int unsigned First = 2 * stage;
    localparam int unsigned Second = First + 1;

    vector_t middle;

    always_comb begin
      middle = vector[stage];
      if (!vector[stage].z[AngleW-1]) begin
        middle.x = vector[stage].x - (vector[stage].y >>> First);
        middle.y = vector[stage].y + (vector[stage].x >>> First);
        middle.z = vector[stage].z - $signed(CordicAngle[First]);
      end else begin
        middle.x = vector[stage].x + (vector[stage].y >>> First);
        middle.y = vector[stage].y - (vector[stage].x >>> First);
        middle.z = vector[stage].z + $signed(CordicAngle[First]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (!middle.z[AngleW-1]) begin
        vector[stage+1].x <= middle.x - (middle.y >>> Second);
        vector[stage+1].y <= middle.y + (middle.x >>> Second);
        vector[stage+1].z <= middle.z - $signed(CordicAngle[Second]);
      end else begin
        vector[stage+1].x <= middle.x + (middle.y >>> Second);
        vector[stage+1].y <= middle.y - (middle.x >>> Second);
        vector[stage+1].z <= middle.z + $signed(CordicAngle[Second]);
      end
    end
  end

  logic unused_products;
  assign unused_products = ^{
    high_high[TauHighW+RhoHighW:HighHighW],
    high_low[TauHighW+RhoSplit:HighLowW],
    low_high[TauSplit+RhoHighW-1:LowHighW]
  };

  // valid bits for the checks only
  logic [Latency:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], valid_i};
    end
  end

  assign re_o = vector[CordicStages].x;
  assign im_o = vector[CordicStages].y;

  `CFI_ASSERT(RotateStagesMatch, Latency == 4 + CordicStages)
  `CFI_ASSERT(RotateAngleResidual,
              valid_q[Latency] |-> (vector[CordicStages].z <= $signed(CordicAngle[CordicIters-1])
              ) && (vector[CordicStages].z >= -$signed(CordicAngle[CordicIters-1])))

endmodule
