`include "cfi_assert.svh"

// subtraction pass datapath, one component
module cfi_wf_sub
  import cfi_pkg::*;
(
    input  logic                                  clk_i,
    input  logic        [BasisMax-1:0][ProjW-1:0] c_i,
    input  logic        [CoefRowW-1:0]            coef_i,
    input  logic        [BasisMax-1:0]            use_i,
    input  logic signed [ SampleW-1:0]            x_i,
    output logic signed [   FiltW-1:0]            y_o
);

  localparam int unsigned ChunkW = 5;
  localparam int unsigned SampleShift = ProjFrac + CoefFrac;
  localparam int unsigned SplitAt = SampleShift - FiltFrac;
  localparam int unsigned Chunks = (ProjW + ChunkW - 1) / ChunkW;
  localparam int unsigned LowW = SplitAt + $clog2(Chunks);
  localparam int unsigned HighW = CoefW + ProjW - SplitAt + $clog2(Chunks);
  localparam int unsigned TotalW = ((LowW > HighW) ? LowW : HighW) + 4;
  localparam logic signed [TotalW-1:0] RoundHalf = TotalW'(1) <<< (SplitAt - 1);
  localparam logic signed [TotalW-1:0] FiltMax = (TotalW'(1) <<< (FiltW - 1)) - 1;
  localparam logic signed [TotalW-1:0] FiltMin = -(TotalW'(1) <<< (FiltW - 1));

  logic [CoefRowW-1:0] coef_q;
  logic signed [SampleW-1:0] x_q[3];

  logic [LowW-1:0] low[BasisMax];
  logic signed [HighW-1:0] high[BasisMax];

  logic signed [TotalW-1:0] low_rest_q;
  logic signed [TotalW-1:0] low_pair_a_q;
  logic signed [TotalW-1:0] low_pair_b_q;
  logic signed [TotalW-1:0] high_rest_q;
  logic signed [TotalW-1:0] high_pair_a_q;
  logic signed [TotalW-1:0] high_pair_b_q;
  logic signed [TotalW-1:0] low_total_q;
  logic signed [TotalW-1:0] high_total_q;
  logic signed [TotalW-1:0] total_q;

  // unused vectors are cleared here, because their words in the store can hold anything
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < BasisMax; k++) begin
      coef_q[CoefW*k+:CoefW] <= use_i[k] ? coef_i[CoefW*k+:CoefW] : '0;
    end
    x_q[0] <= x_i;
    x_q[1] <= x_q[0];
    x_q[2] <= x_q[1];
  end

  for (genvar k = 0; k < BasisMax; k++) begin : gen_basis
    cfi_wf_mult #(
        .WidthA (CoefW),
        .WidthB (ProjW),
        .ChunkW (ChunkW),
        .SplitAt(SplitAt)
    ) u_mult (
        .clk_i (clk_i),
        .a_i   (coef_q[CoefW*k+:CoefW]),
        .b_i   (c_i[k]),
        .low_o (low[k]),
        .high_o(high[k])
    );
  end

  // S + 2^33 = x * 2^46 + 2^33 - sum of c_k * b_k, kept as high * 2^34 + low
  always_ff @(posedge clk_i) begin
    low_rest_q <= RoundHalf - TotalW'(low[4]);
    low_pair_a_q <= TotalW'(low[0]) + TotalW'(low[1]);
    low_pair_b_q <= TotalW'(low[2]) + TotalW'(low[3]);
    high_rest_q <= (TotalW'(x_q[2]) <<< (SampleShift - SplitAt)) - TotalW'(high[4]);
    high_pair_a_q <= TotalW'(high[0]) + TotalW'(high[1]);
    high_pair_b_q <= TotalW'(high[2]) + TotalW'(high[3]);

    low_total_q <= low_rest_q - low_pair_a_q - low_pair_b_q;
    high_total_q <= high_rest_q - high_pair_a_q - high_pair_b_q;

    total_q <= high_total_q + (low_total_q >>> SplitAt);
  end

  // saturation
  always_comb begin
    if (total_q > FiltMax) begin
      y_o = FiltMax[FiltW-1:0];
    end else if (total_q < FiltMin) begin
      y_o = FiltMin[FiltW-1:0];
    end else begin
      y_o = total_q[FiltW-1:0];
    end
  end

endmodule
