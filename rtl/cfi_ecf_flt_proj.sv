`include "cfi_assert.svh"

// projection pass datapath
module cfi_ecf_flt_proj
  import cfi_ecf_pkg::*;
#(
    parameter  int unsigned Vectors  = 6,
    parameter  int unsigned ProjW    = 36,
    parameter  int unsigned ProjFrac = 16,
    parameter  int unsigned SlotW    = 2,
    localparam int unsigned RowW     = Vectors * BasisWordW
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  logic                                   first_i,
    input  logic                                   last_i,
    input  logic        [  SlotW-1:0]              slot_i,
    input  logic        [  RankW-1:0]              rank_i,
    input  cfi_ecf_iq_t                            x_i,
    input  logic        [   RowW-1:0]              row_i,
    output logic                                   done_o,
    output logic        [  SlotW-1:0]              done_slot_o,
    output logic        [Vectors-1:0][2*ProjW-1:0] c_o
);

  localparam int unsigned PieceW = 8;
  localparam int unsigned PiecesB = (BasisW + PieceW - 1) / PieceW;
  localparam int unsigned PartW = SampleW + PieceW + 2;
  localparam int unsigned RoundShift = BasisFrac - ProjFrac;
  // |P| <= 2^48 for 32 samples
  localparam int unsigned SumW = 50;
  localparam int unsigned CarryLowW = 25;
  localparam int unsigned CarryHighW = SumW - CarryLowW;
  localparam int unsigned LowKeepW = CarryLowW - RoundShift;
  localparam int unsigned JoinW = SumW - RoundShift;
  localparam int unsigned Words = 2 * PiecesB + 3;
  localparam int unsigned PartStage = 1;
  localparam int unsigned AccStage = PartStage + 1;
  localparam int unsigned JoinStage = AccStage + 2;

  typedef logic [SumW-1:0] word_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [SlotW-1:0] slot;
  } meta_t;

  typedef struct packed {
    logic [CarryHighW-1:0] upper_sum;
    logic [CarryHighW-1:0] upper_carry;
    logic carry_in;
    logic [LowKeepW-1:0] low;
  } join_low_t;

  // part pb of a product at its weight, sign-extended where a signed piece took part
  function automatic word_t placed(logic [PartW-1:0] part, int unsigned pb);
    return word_t'($signed(part)) << (pb * PieceW);
  endfunction

  logic [JoinStage:0] valid_q;
  meta_t meta_q[JoinStage+1];
  logic [RowW-1:0] row_q;
  cfi_ecf_iq_t x_q[Vectors];

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[JoinStage-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= '{first: first_i, last: last_i, slot: slot_i};
    for (int stage = 1; stage <= JoinStage; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // Vectors at or above the rank are cleared, so their coefficients come out zero. The sample is held
  // once for each vector to keep its fanout down.
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      row_q[BasisWordW*j+:BasisWordW] <= (RankW'(j) < rank_i) ? row_i[BasisWordW*j+:BasisWordW] : '0;
      x_q[j] <= x_i;
    end
  end

  // products, and accumulators in carry-save form, the rounding half added on the first sample
  word_t acc_re_sum_q  [Vectors];
  word_t acc_re_carry_q[Vectors];
  word_t acc_im_sum_q  [Vectors];
  word_t acc_im_carry_q[Vectors];

  for (genvar j = 0; j < Vectors; j++) begin : gen_vector
    logic signed [BasisW-1:0] v_re;
    logic signed [BasisW-1:0] v_im;
    logic [0:0][PiecesB-1:0][PartW-1:0] part_rr;
    logic [0:0][PiecesB-1:0][PartW-1:0] part_ii;
    logic [0:0][PiecesB-1:0][PartW-1:0] part_ri;
    logic [0:0][PiecesB-1:0][PartW-1:0] part_ir;
    logic [Words-1:0][SumW-1:0] re_words;
    logic [Words-1:0][SumW-1:0] im_words;
    word_t re_sum;
    word_t re_carry;
    word_t im_sum;
    word_t im_carry;

    assign v_re = row_q[BasisWordW*j+:BasisW];
    assign v_im = row_q[BasisWordW*j+BasisW+:BasisW];

    cfi_ecf_flt_mult #(
        .WidthA(SampleW),
        .WidthB(BasisW),
        .PieceA(SampleW),
        .PieceB(PieceW)
    ) u_mult_rr (
        .clk_i (clk_i),
        .a_i   (x_q[j].i),
        .b_i   (v_re),
        .part_o(part_rr)
    );

    cfi_ecf_flt_mult #(
        .WidthA(SampleW),
        .WidthB(BasisW),
        .PieceA(SampleW),
        .PieceB(PieceW)
    ) u_mult_ii (
        .clk_i (clk_i),
        .a_i   (x_q[j].q),
        .b_i   (v_im),
        .part_o(part_ii)
    );

    cfi_ecf_flt_mult #(
        .WidthA(SampleW),
        .WidthB(BasisW),
        .PieceA(SampleW),
        .PieceB(PieceW)
    ) u_mult_ri (
        .clk_i (clk_i),
        .a_i   (x_q[j].q),
        .b_i   (v_re),
        .part_o(part_ri)
    );

    cfi_ecf_flt_mult #(
        .WidthA(SampleW),
        .WidthB(BasisW),
        .PieceA(SampleW),
        .PieceB(PieceW)
    ) u_mult_ir (
        .clk_i (clk_i),
        .a_i   (x_q[j].i),
        .b_i   (v_im),
        .part_o(part_ir)
    );

    // P takes conj(v) x = (vr xr + vi xi) + i (vr xi - vi xr), a subtracted word as its complement
    // with its +1 in the constant word
    always_comb begin
      for (int unsigned pb = 0; pb < PiecesB; pb++) begin
        re_words[pb] = placed(part_rr[0][pb], pb);
        re_words[PiecesB+pb] = placed(part_ii[0][pb], pb);
        im_words[pb] = placed(part_ri[0][pb], pb);
        im_words[PiecesB+pb] = ~placed(part_ir[0][pb], pb);
      end
      re_words[2*PiecesB] = meta_q[PartStage].first ? '0 : acc_re_sum_q[j];
      re_words[2*PiecesB+1] = meta_q[PartStage].first ? '0 : acc_re_carry_q[j];
      re_words[2*PiecesB+2] = meta_q[PartStage].first ? word_t'(1) << (RoundShift - 1) : '0;
      im_words[2*PiecesB] = meta_q[PartStage].first ? '0 : acc_im_sum_q[j];
      im_words[2*PiecesB+1] = meta_q[PartStage].first ? '0 : acc_im_carry_q[j];
      im_words[2*PiecesB+2] = (meta_q[PartStage].first ? word_t'(1) << (RoundShift - 1) : '0)
                              | word_t'(PiecesB);
    end

    cfi_ecf_flt_csa #(
        .Width (SumW),
        .Inputs(Words)
    ) u_re_csa (
        .word_i (re_words),
        .sum_o  (re_sum),
        .carry_o(re_carry)
    );

    cfi_ecf_flt_csa #(
        .Width (SumW),
        .Inputs(Words)
    ) u_im_csa (
        .word_i (im_words),
        .sum_o  (im_sum),
        .carry_o(im_carry)
    );

    always_ff @(posedge clk_i) begin
      if (valid_q[PartStage]) begin
        acc_re_sum_q[j]   <= re_sum;
        acc_re_carry_q[j] <= re_carry;
        acc_im_sum_q[j]   <= im_sum;
        acc_im_carry_q[j] <= im_carry;
      end
    end
  end

  // floor((P + 2^9) / 2^10), the two words added in two short pieces, one a stage
  function automatic join_low_t join_low(word_t sum, word_t carry);
    logic [CarryLowW:0] low;
    join_low_t joined;
    low = {1'b0, sum[CarryLowW-1:0]} + {1'b0, carry[CarryLowW-1:0]};
    joined.upper_sum = sum[SumW-1:CarryLowW];
    joined.upper_carry = carry[SumW-1:CarryLowW];
    joined.carry_in = low[CarryLowW];
    joined.low = low[CarryLowW-1:RoundShift];
    return joined;
  endfunction

  function automatic logic signed [JoinW-1:0] join_high(join_low_t low);
    logic [CarryHighW-1:0] high;
    high = low.upper_sum + low.upper_carry + CarryHighW'(low.carry_in);
    return {high, low.low};
  endfunction

  join_low_t join_low_re_q[Vectors];
  join_low_t join_low_im_q[Vectors];
  logic signed [JoinW-1:0] join_re_q[Vectors];
  logic signed [JoinW-1:0] join_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      join_low_re_q[j] <= join_low(acc_re_sum_q[j], acc_re_carry_q[j]);
      join_low_im_q[j] <= join_low(acc_im_sum_q[j], acc_im_carry_q[j]);
      join_re_q[j] <= join_high(join_low_re_q[j]);
      join_im_q[j] <= join_high(join_low_im_q[j]);
    end
  end

  // saturation, on the bits above the coefficient word alone
  function automatic logic [ProjW-1:0] saturate(logic signed [JoinW-1:0] joined);
    if (joined[JoinW-1:ProjW-1] == '0 || joined[JoinW-1:ProjW-1] == '1) begin
      return joined[ProjW-1:0];
    end
    return joined[JoinW-1] ? {1'b1, {(ProjW - 1) {1'b0}}} : {1'b0, {(ProjW - 1) {1'b1}}};
  endfunction

  always_comb begin
    for (int j = 0; j < Vectors; j++) begin
      c_o[j] = {saturate(join_im_q[j]), saturate(join_re_q[j])};
    end
  end

  assign done_o = valid_q[JoinStage] && meta_q[JoinStage].last;
  assign done_slot_o = meta_q[JoinStage].slot;

  `CFI_ASSERT(ProjRankLegal, valid_i |-> rank_i <= RankW'(Vectors))
  `CFI_ASSERT(ProjDoneKnown, !$isunknown(done_o))

endmodule
