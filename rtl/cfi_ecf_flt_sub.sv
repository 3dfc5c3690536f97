`include "cfi_assert.svh"

// subtraction pass datapath, both parts
module cfi_ecf_flt_sub
  import cfi_ecf_pkg::*;
#(
    parameter  int unsigned Vectors  = 6,
    parameter  int unsigned ProjW    = 36,
    parameter  int unsigned ProjFrac = 16,
    localparam int unsigned RowW     = Vectors * BasisWordW
) (
    input  logic                                     clk_i,
    input  logic          [  RankW-1:0]              rank_i,
    input  logic          [   RowW-1:0]              row_i,
    input  cfi_ecf_iq_t                              x_i,
    input  logic          [Vectors-1:0][2*ProjW-1:0] c_i,
    output cfi_ecf_filt_t                            y_o
);

  localparam int unsigned ProductW = BasisW + ProjW;
  localparam int unsigned SumW = 64;
  localparam int unsigned SampleShift = BasisFrac + ProjFrac;
  localparam int unsigned RoundShift = SampleShift - FiltFrac;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (RoundShift - 1);
  localparam int unsigned RoundedW = SumW - RoundShift;
  localparam logic signed [RoundedW-1:0] FiltMax = (RoundedW'(1) <<< (FiltW - 1)) - 1;
  localparam logic signed [RoundedW-1:0] FiltMin = -(RoundedW'(1) <<< (FiltW - 1));
  localparam int unsigned XDelay = 4;

  // the adder tree below is laid out for six vectors
  if (Vectors != 6) begin : gen_vectors_check
    $error("cfi_ecf_flt_sub takes six vectors");
  end

  logic [RowW-1:0] row_q;
  cfi_ecf_iq_t x_q[XDelay+1];

  // vectors at or above the rank are cleared, because their words may hold any value
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      row_q[BasisWordW*j+:BasisWordW] <= (j < int'(rank_i)) ? row_i[BasisWordW*j+:BasisWordW] : '0;
    end
    x_q[0] <= x_i;
    for (int stage = 1; stage <= XDelay; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
  end

  // four products a vector
  logic signed [ProductW-1:0] rr[Vectors];
  logic signed [ProductW-1:0] ii[Vectors];
  logic signed [ProductW-1:0] ri[Vectors];
  logic signed [ProductW-1:0] ir[Vectors];

  for (genvar j = 0; j < Vectors; j++) begin : gen_vector
    logic signed [BasisW-1:0] v_re;
    logic signed [BasisW-1:0] v_im;
    logic signed [ ProjW-1:0] c_re;
    logic signed [ ProjW-1:0] c_im;

    assign v_re = row_q[BasisWordW*j+:BasisW];
    assign v_im = row_q[BasisWordW*j+BasisW+:BasisW];
    assign c_re = c_i[j][ProjW-1:0];
    assign c_im = c_i[j][2*ProjW-1:ProjW];

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .LowW  (ProjW / 2)
    ) u_mult_rr (
        .clk_i    (clk_i),
        .a_i      (v_re),
        .b_i      (c_re),
        .product_o(rr[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .LowW  (ProjW / 2)
    ) u_mult_ii (
        .clk_i    (clk_i),
        .a_i      (v_im),
        .b_i      (c_im),
        .product_o(ii[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .LowW  (ProjW / 2)
    ) u_mult_ri (
        .clk_i    (clk_i),
        .a_i      (v_re),
        .b_i      (c_im),
        .product_o(ri[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .LowW  (ProjW / 2)
    ) u_mult_ir (
        .clk_i    (clk_i),
        .a_i      (v_im),
        .b_i      (c_re),
        .product_o(ir[j])
    );
  end

  // v c, one pair sum a part
  logic signed [SumW-1:0] pair_re_q[Vectors];
  logic signed [SumW-1:0] pair_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      pair_re_q[j] <= SumW'(rr[j]) - SumW'(ii[j]);
      pair_im_q[j] <= SumW'(ri[j]) + SumW'(ir[j]);
    end
  end

  // adder tree, S = x * 2^38 + 2^25 - sum of v c
  logic signed [SumW-1:0] quad_re_q[Vectors/2];
  logic signed [SumW-1:0] quad_im_q[Vectors/2];
  logic signed [SumW-1:0] half_re_q[2];
  logic signed [SumW-1:0] half_im_q[2];
  logic signed [SumW-1:0] total_re_q;
  logic signed [SumW-1:0] total_im_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < Vectors / 2; pair++) begin
      quad_re_q[pair] <= pair_re_q[2*pair] + pair_re_q[2*pair+1];
      quad_im_q[pair] <= pair_im_q[2*pair] + pair_im_q[2*pair+1];
    end

    half_re_q[0] <= quad_re_q[0] + quad_re_q[1];
    half_im_q[0] <= quad_im_q[0] + quad_im_q[1];
    half_re_q[1] <= ((SumW'(x_q[XDelay].i) <<< SampleShift) | RoundHalf) - quad_re_q[2];
    half_im_q[1] <= ((SumW'(x_q[XDelay].q) <<< SampleShift) | RoundHalf) - quad_im_q[2];

    total_re_q   <= half_re_q[1] - half_re_q[0];
    total_im_q   <= half_im_q[1] - half_im_q[0];
  end

  // floor(S / 2^26) and saturation
  function automatic logic [FiltW-1:0] saturate(logic signed [SumW-1:0] total);
    logic signed [RoundedW-1:0] rounded;
    rounded = RoundedW'(total >>> RoundShift);
    if (rounded > FiltMax) begin
      return FiltMax[FiltW-1:0];
    end
    if (rounded < FiltMin) begin
      return FiltMin[FiltW-1:0];
    end
    return rounded[FiltW-1:0];
  endfunction

  assign y_o.i = saturate(total_re_q);
  assign y_o.q = saturate(total_im_q);

endmodule
