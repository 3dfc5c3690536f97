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
  localparam int unsigned RoundShift = SampleShift - FiltFrac;
  localparam int unsigned PieceA = 12;
  localparam int unsigned PieceB = 9;
  localparam int unsigned PiecesA = (BasisW + PieceA - 1) / PieceA;
  localparam int unsigned PiecesB = (ProjW + PieceB - 1) / PieceB;
  localparam int unsigned Parts = PiecesA * PiecesB;
  localparam int unsigned PartW = PieceA + PieceB + 2;
  // |S| < 2^66 for any basis words and coefficients
  localparam int unsigned SumW = 67;
  localparam int unsigned JoinedW = SumW - RoundShift;
  localparam int unsigned CarryLowW = 23;
  localparam int unsigned CarryMidW = 22;
  localparam int unsigned CarryHighW = SumW - CarryLowW - CarryMidW;
  localparam int unsigned MidKeepW = CarryLowW + CarryMidW - RoundShift;
  localparam int unsigned VectorWords = 2 * Parts;
  localparam int unsigned XDelay = 2;

  typedef logic [SumW-1:0] word_t;

  // the constant of S, with the +1 of every word that is subtracted as its complement
  function automatic word_t constant_word(int unsigned negated);
    return word_t'(1) << (RoundShift - 1) | word_t'(negated);
  endfunction

  // part (pa, pb) of a product at its weight, sign-extended where a signed piece took part
  function automatic word_t placed(logic [PartW-1:0] part, int unsigned pa, int unsigned pb);
    word_t word;
    if (pa == PiecesA - 1 || pb == PiecesB - 1) begin
      word = word_t'($signed(part));
    end else begin
      word = word_t'(part);
    end
    return word << (pa * PieceA + pb * PieceB);
  endfunction

  logic [RowW-1:0] row_q;
  cfi_ecf_iq_t x_q[XDelay+1];

  // vectors at or above the rank are cleared, because their words may hold any value
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      row_q[BasisWordW*j+:BasisWordW] <= (RankW'(j) < rank_i) ? row_i[BasisWordW*j+:BasisWordW] : '0;
    end
    x_q[0] <= x_i;
    for (int stage = 1; stage <= XDelay; stage++) begin
      x_q[stage] <= x_q[stage-1];
    end
  end

  // products and their carry-save sums for each vector
  word_t vector_re_sum_q  [Vectors];
  word_t vector_re_carry_q[Vectors];
  word_t vector_im_sum_q  [Vectors];
  word_t vector_im_carry_q[Vectors];

  for (genvar j = 0; j < Vectors; j++) begin : gen_vector
    logic signed [BasisW-1:0] v_re;
    logic signed [BasisW-1:0] v_im;
    logic signed [ProjW-1:0] c_re;
    logic signed [ProjW-1:0] c_im;
    logic [PiecesA-1:0][PiecesB-1:0][PartW-1:0] part_rr;
    logic [PiecesA-1:0][PiecesB-1:0][PartW-1:0] part_ii;
    logic [PiecesA-1:0][PiecesB-1:0][PartW-1:0] part_ri;
    logic [PiecesA-1:0][PiecesB-1:0][PartW-1:0] part_ir;
    logic [VectorWords-1:0][SumW-1:0] re_words;
    logic [VectorWords-1:0][SumW-1:0] im_words;
    word_t re_sum;
    word_t re_carry;
    word_t im_sum;
    word_t im_carry;

    assign v_re = row_q[BasisWordW*j+:BasisW];
    assign v_im = row_q[BasisWordW*j+BasisW+:BasisW];
    assign c_re = c_i[j][ProjW-1:0];
    assign c_im = c_i[j][2*ProjW-1:ProjW];

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .PieceA(PieceA),
        .PieceB(PieceB)
    ) u_mult_rr (
        .clk_i (clk_i),
        .a_i   (v_re),
        .b_i   (c_re),
        .part_o(part_rr)
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .PieceA(PieceA),
        .PieceB(PieceB)
    ) u_mult_ii (
        .clk_i (clk_i),
        .a_i   (v_im),
        .b_i   (c_im),
        .part_o(part_ii)
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .PieceA(PieceA),
        .PieceB(PieceB)
    ) u_mult_ri (
        .clk_i (clk_i),
        .a_i   (v_re),
        .b_i   (c_im),
        .part_o(part_ri)
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(ProjW),
        .PieceA(PieceA),
        .PieceB(PieceB)
    ) u_mult_ir (
        .clk_i (clk_i),
        .a_i   (v_im),
        .b_i   (c_re),
        .part_o(part_ir)
    );

    // S takes -(vr cr - vi ci) and -(vr ci + vi cr), a subtracted word as its complement
    always_comb begin
      for (int unsigned pa = 0; pa < PiecesA; pa++) begin
        for (int unsigned pb = 0; pb < PiecesB; pb++) begin
          re_words[pa*PiecesB+pb] = ~placed(part_rr[pa][pb], pa, pb);
          re_words[Parts+pa*PiecesB+pb] = placed(part_ii[pa][pb], pa, pb);
          im_words[pa*PiecesB+pb] = ~placed(part_ri[pa][pb], pa, pb);
          im_words[Parts+pa*PiecesB+pb] = ~placed(part_ir[pa][pb], pa, pb);
        end
      end
    end

    cfi_ecf_flt_csa #(
        .Width (SumW),
        .Inputs(VectorWords)
    ) u_re_csa (
        .word_i (re_words),
        .sum_o  (re_sum),
        .carry_o(re_carry)
    );

    cfi_ecf_flt_csa #(
        .Width (SumW),
        .Inputs(VectorWords)
    ) u_im_csa (
        .word_i (im_words),
        .sum_o  (im_sum),
        .carry_o(im_carry)
    );

    always_ff @(posedge clk_i) begin
      vector_re_sum_q[j]   <= re_sum;
      vector_re_carry_q[j] <= re_carry;
      vector_im_sum_q[j]   <= im_sum;
      vector_im_carry_q[j] <= im_carry;
    end
  end

  // S = x * 2^42 + 2^29 - sum of v c, in carry-save form
  logic [2*Vectors:0][SumW-1:0] total_re_words;
  logic [2*Vectors:0][SumW-1:0] total_im_words;
  word_t total_re_sum;
  word_t total_re_carry;
  word_t total_im_sum;
  word_t total_im_carry;
  word_t total_re_sum_q;
  word_t total_re_carry_q;
  word_t total_im_sum_q;
  word_t total_im_carry_q;

  always_comb begin
    for (int j = 0; j < Vectors; j++) begin
      total_re_words[2*j]   = vector_re_sum_q[j];
      total_re_words[2*j+1] = vector_re_carry_q[j];
      total_im_words[2*j]   = vector_im_sum_q[j];
      total_im_words[2*j+1] = vector_im_carry_q[j];
    end
    total_re_words[2*Vectors] = (word_t'($signed(x_q[XDelay].i)) << SampleShift) |
        constant_word(Vectors * Parts);
    total_im_words[2*Vectors] = (word_t'($signed(x_q[XDelay].q)) << SampleShift) |
        constant_word(2 * Vectors * Parts);
  end

  cfi_ecf_flt_csa #(
      .Width (SumW),
      .Inputs(2 * Vectors + 1)
  ) u_total_re_csa (
      .word_i (total_re_words),
      .sum_o  (total_re_sum),
      .carry_o(total_re_carry)
  );

  cfi_ecf_flt_csa #(
      .Width (SumW),
      .Inputs(2 * Vectors + 1)
  ) u_total_im_csa (
      .word_i (total_im_words),
      .sum_o  (total_im_sum),
      .carry_o(total_im_carry)
  );

  always_ff @(posedge clk_i) begin
    total_re_sum_q   <= total_re_sum;
    total_re_carry_q <= total_re_carry;
    total_im_sum_q   <= total_im_sum;
    total_im_carry_q <= total_im_carry;
  end

  // floor(S / 2^30), the two words added in three short pieces, one a stage
  typedef struct packed {
    logic [CarryHighW+CarryMidW-1:0] upper_sum;
    logic [CarryHighW+CarryMidW-1:0] upper_carry;
    logic carry_in;
  } join_low_t;

  typedef struct packed {
    logic [CarryHighW-1:0] upper_sum;
    logic [CarryHighW-1:0] upper_carry;
    logic carry_in;
    logic [MidKeepW-1:0] mid;
  } join_mid_t;

  function automatic join_low_t join_low(word_t sum, word_t carry);
    logic [CarryLowW:0] low;
    join_low_t joined;
    low = {1'b0, sum[CarryLowW-1:0]} + {1'b0, carry[CarryLowW-1:0]};
    joined.upper_sum = sum[SumW-1:CarryLowW];
    joined.upper_carry = carry[SumW-1:CarryLowW];
    joined.carry_in = low[CarryLowW];
    return joined;
  endfunction

  function automatic join_mid_t join_mid(join_low_t low);
    logic [CarryMidW:0] mid;
    join_mid_t joined;
    mid = {1'b0, low.upper_sum[CarryMidW-1:0]} + {1'b0, low.upper_carry[CarryMidW-1:0]}
          + (CarryMidW + 1)'(low.carry_in);
    joined.upper_sum = low.upper_sum[CarryHighW+CarryMidW-1:CarryMidW];
    joined.upper_carry = low.upper_carry[CarryHighW+CarryMidW-1:CarryMidW];
    joined.carry_in = mid[CarryMidW];
    joined.mid = mid[CarryMidW-1:CarryMidW-MidKeepW];
    return joined;
  endfunction

  function automatic logic signed [JoinedW-1:0] join_high(join_mid_t mid);
    logic [CarryHighW-1:0] high;
    high = mid.upper_sum + mid.upper_carry + CarryHighW'(mid.carry_in);
    return {high, mid.mid};
  endfunction

  join_low_t join_low_re_q;
  join_low_t join_low_im_q;
  join_mid_t join_mid_re_q;
  join_mid_t join_mid_im_q;
  logic signed [JoinedW-1:0] joined_re_q;
  logic signed [JoinedW-1:0] joined_im_q;

  always_ff @(posedge clk_i) begin
    join_low_re_q <= join_low(total_re_sum_q, total_re_carry_q);
    join_low_im_q <= join_low(total_im_sum_q, total_im_carry_q);
    join_mid_re_q <= join_mid(join_low_re_q);
    join_mid_im_q <= join_mid(join_low_im_q);
    joined_re_q   <= join_high(join_mid_re_q);
    joined_im_q   <= join_high(join_mid_im_q);
  end

  // saturation, on the bits above the output word alone
  function automatic logic [FiltW-1:0] saturate(logic signed [JoinedW-1:0] joined);
    if (joined[JoinedW-1:FiltW-1] == '0 || joined[JoinedW-1:FiltW-1] == '1) begin
      return joined[FiltW-1:0];
    end
    return joined[JoinedW-1] ? {1'b1, {(FiltW - 1) {1'b0}}} : {1'b0, {(FiltW - 1) {1'b1}}};
  endfunction

  assign y_o.i = saturate(joined_re_q);
  assign y_o.q = saturate(joined_im_q);

endmodule
