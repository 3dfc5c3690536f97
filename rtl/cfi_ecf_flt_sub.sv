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

  localparam int unsigned SampleShift = BasisFrac + ProjFrac;
  localparam int unsigned SplitAt = SampleShift - FiltFrac;
  localparam int unsigned PieceA = 12;
  localparam int unsigned PieceB = 9;
  localparam int unsigned ProductLowW = SplitAt + $clog2(
      ((BasisW + PieceA - 1) / PieceA) * ((ProjW + PieceB - 1) / PieceB)
  );
  localparam int unsigned ProductHighW = BasisW + ProjW - SplitAt + 1;
  localparam int unsigned HighW = 38;
  localparam int unsigned LowW = ProductLowW + 5;
  localparam logic signed [LowW-1:0] RoundHalf = LowW'(1) <<< (SplitAt - 1);
  localparam logic signed [HighW-1:0] FiltMax = (HighW'(1) <<< (FiltW - 1)) - 1;
  localparam logic signed [HighW-1:0] FiltMin = -(HighW'(1) <<< (FiltW - 1));
  localparam int unsigned XDelay = 5;

  // the adder tree below is laid out for six vectors
  if (Vectors != 6) begin : gen_vectors_check
    $error("cfi_ecf_flt_sub takes six vectors");
  end

  // every wide value is carried as high * 2^30 + low, low signed, so that no add runs across bit 30
  typedef struct packed {
    logic signed [HighW-1:0] high;
    logic signed [LowW-1:0]  low;
  } split_t;

  function automatic split_t add(split_t a, split_t b);
    return '{high: a.high + b.high, low: a.low + b.low};
  endfunction

  function automatic split_t subtract(split_t a, split_t b);
    return '{high: a.high - b.high, low: a.low - b.low};
  endfunction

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
  split_t rr[Vectors];
  split_t ii[Vectors];
  split_t ri[Vectors];
  split_t ir[Vectors];

  for (genvar j = 0; j < Vectors; j++) begin : gen_vector
    logic signed [BasisW-1:0] v_re;
    logic signed [BasisW-1:0] v_im;
    logic signed [ProjW-1:0] c_re;
    logic signed [ProjW-1:0] c_im;
    logic [ProductLowW-1:0] low_rr;
    logic [ProductLowW-1:0] low_ii;
    logic [ProductLowW-1:0] low_ri;
    logic [ProductLowW-1:0] low_ir;
    logic signed [ProductHighW-1:0] high_rr;
    logic signed [ProductHighW-1:0] high_ii;
    logic signed [ProductHighW-1:0] high_ri;
    logic signed [ProductHighW-1:0] high_ir;

    assign v_re = row_q[BasisWordW*j+:BasisW];
    assign v_im = row_q[BasisWordW*j+BasisW+:BasisW];
    assign c_re = c_i[j][ProjW-1:0];
    assign c_im = c_i[j][2*ProjW-1:ProjW];

    cfi_ecf_flt_mult #(
        .WidthA (BasisW),
        .WidthB (ProjW),
        .PieceA (PieceA),
        .PieceB (PieceB),
        .SplitAt(SplitAt)
    ) u_mult_rr (
        .clk_i (clk_i),
        .a_i   (v_re),
        .b_i   (c_re),
        .low_o (low_rr),
        .high_o(high_rr)
    );

    cfi_ecf_flt_mult #(
        .WidthA (BasisW),
        .WidthB (ProjW),
        .PieceA (PieceA),
        .PieceB (PieceB),
        .SplitAt(SplitAt)
    ) u_mult_ii (
        .clk_i (clk_i),
        .a_i   (v_im),
        .b_i   (c_im),
        .low_o (low_ii),
        .high_o(high_ii)
    );

    cfi_ecf_flt_mult #(
        .WidthA (BasisW),
        .WidthB (ProjW),
        .PieceA (PieceA),
        .PieceB (PieceB),
        .SplitAt(SplitAt)
    ) u_mult_ri (
        .clk_i (clk_i),
        .a_i   (v_re),
        .b_i   (c_im),
        .low_o (low_ri),
        .high_o(high_ri)
    );

    cfi_ecf_flt_mult #(
        .WidthA (BasisW),
        .WidthB (ProjW),
        .PieceA (PieceA),
        .PieceB (PieceB),
        .SplitAt(SplitAt)
    ) u_mult_ir (
        .clk_i (clk_i),
        .a_i   (v_im),
        .b_i   (c_re),
        .low_o (low_ir),
        .high_o(high_ir)
    );

    assign rr[j] = '{high: HighW'(high_rr), low: LowW'({1'b0, low_rr})};
    assign ii[j] = '{high: HighW'(high_ii), low: LowW'({1'b0, low_ii})};
    assign ri[j] = '{high: HighW'(high_ri), low: LowW'({1'b0, low_ri})};
    assign ir[j] = '{high: HighW'(high_ir), low: LowW'({1'b0, low_ir})};
  end

  // adder tree, S = x * 2^42 + 2^29 - sum of v c
  split_t pair_re_q[Vectors];
  split_t pair_im_q[Vectors];
  split_t quad_re_q[Vectors/2];
  split_t quad_im_q[Vectors/2];
  split_t half_re_q[2];
  split_t half_im_q[2];
  split_t total_re_q;
  split_t total_im_q;
  split_t sample_re;
  split_t sample_im;

  assign sample_re = '{high: HighW'(x_q[XDelay].i) <<< FiltFrac, low: RoundHalf};
  assign sample_im = '{high: HighW'(x_q[XDelay].q) <<< FiltFrac, low: RoundHalf};

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      pair_re_q[j] <= subtract(rr[j], ii[j]);
      pair_im_q[j] <= add(ri[j], ir[j]);
    end

    for (int pair = 0; pair < Vectors / 2; pair++) begin
      quad_re_q[pair] <= add(pair_re_q[2*pair], pair_re_q[2*pair+1]);
      quad_im_q[pair] <= add(pair_im_q[2*pair], pair_im_q[2*pair+1]);
    end

    half_re_q[0] <= add(quad_re_q[0], quad_re_q[1]);
    half_im_q[0] <= add(quad_im_q[0], quad_im_q[1]);
    half_re_q[1] <= subtract(sample_re, quad_re_q[2]);
    half_im_q[1] <= subtract(sample_im, quad_im_q[2]);

    total_re_q   <= subtract(half_re_q[1], half_re_q[0]);
    total_im_q   <= subtract(half_im_q[1], half_im_q[0]);
  end

  // floor(S / 2^30), the carries of the low sum joined to the high sum
  logic signed [HighW-1:0] joined_re_q;
  logic signed [HighW-1:0] joined_im_q;

  always_ff @(posedge clk_i) begin
    joined_re_q <= total_re_q.high + HighW'(total_re_q.low >>> SplitAt);
    joined_im_q <= total_im_q.high + HighW'(total_im_q.low >>> SplitAt);
  end

  // saturation
  function automatic logic [FiltW-1:0] saturate(logic signed [HighW-1:0] joined);
    if (joined > FiltMax) begin
      return FiltMax[FiltW-1:0];
    end
    if (joined < FiltMin) begin
      return FiltMin[FiltW-1:0];
    end
    return joined[FiltW-1:0];
  endfunction

  assign y_o.i = saturate(joined_re_q);
  assign y_o.q = saturate(joined_im_q);

endmodule
