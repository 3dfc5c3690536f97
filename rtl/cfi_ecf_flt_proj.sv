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
  localparam int unsigned SplitAt = 20;
  localparam int unsigned Pieces = (BasisW + PieceW - 1) / PieceW;
  localparam int unsigned ProductLowW = SplitAt + $clog2(Pieces);
  localparam int unsigned ProductHighW = SampleW + BasisW - SplitAt + 1;
  localparam int unsigned AccLowW = ProductLowW + 2 + FrameIdxW;
  localparam int unsigned AccHighW = ProductHighW + 1 + FrameIdxW;
  localparam int unsigned RoundShift = BasisFrac - ProjFrac;
  localparam int unsigned JoinW = AccHighW + SplitAt - RoundShift;
  localparam logic signed [AccLowW-1:0] RoundHalf = AccLowW'(1) <<< (RoundShift - 1);
  localparam logic signed [JoinW-1:0] ProjMax = (JoinW'(1) <<< (ProjW - 1)) - 1;
  localparam logic signed [JoinW-1:0] ProjMin = -(JoinW'(1) <<< (ProjW - 1));
  localparam int unsigned MultStages = 2;
  localparam int unsigned PairStage = MultStages + 1;
  localparam int unsigned AccStage = PairStage + 1;
  localparam int unsigned JoinStage = AccStage + 1;

  // sums are carried as high * 2^20 + low, low signed, so that no add runs across bit 20
  typedef struct packed {
    logic signed [AccHighW-1:0] high;
    logic signed [AccLowW-1:0]  low;
  } split_t;

  typedef struct packed {
    logic first;
    logic last;
    logic [SlotW-1:0] slot;
  } meta_t;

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
      row_q[BasisWordW*j+:BasisWordW] <= (j < int'(rank_i)) ? row_i[BasisWordW*j+:BasisWordW] : '0;
      x_q[j] <= x_i;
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

    cfi_ecf_flt_mult #(
        .WidthA (SampleW),
        .WidthB (BasisW),
        .PieceA (SampleW),
        .PieceB (PieceW),
        .SplitAt(SplitAt)
    ) u_mult_rr (
        .clk_i (clk_i),
        .a_i   (x_q[j].i),
        .b_i   (v_re),
        .low_o (low_rr),
        .high_o(high_rr)
    );

    cfi_ecf_flt_mult #(
        .WidthA (SampleW),
        .WidthB (BasisW),
        .PieceA (SampleW),
        .PieceB (PieceW),
        .SplitAt(SplitAt)
    ) u_mult_ii (
        .clk_i (clk_i),
        .a_i   (x_q[j].q),
        .b_i   (v_im),
        .low_o (low_ii),
        .high_o(high_ii)
    );

    cfi_ecf_flt_mult #(
        .WidthA (SampleW),
        .WidthB (BasisW),
        .PieceA (SampleW),
        .PieceB (PieceW),
        .SplitAt(SplitAt)
    ) u_mult_ri (
        .clk_i (clk_i),
        .a_i   (x_q[j].q),
        .b_i   (v_re),
        .low_o (low_ri),
        .high_o(high_ri)
    );

    cfi_ecf_flt_mult #(
        .WidthA (SampleW),
        .WidthB (BasisW),
        .PieceA (SampleW),
        .PieceB (PieceW),
        .SplitAt(SplitAt)
    ) u_mult_ir (
        .clk_i (clk_i),
        .a_i   (x_q[j].i),
        .b_i   (v_im),
        .low_o (low_ir),
        .high_o(high_ir)
    );

    assign rr[j] = '{high: AccHighW'(high_rr), low: AccLowW'({1'b0, low_rr})};
    assign ii[j] = '{high: AccHighW'(high_ii), low: AccLowW'({1'b0, low_ii})};
    assign ri[j] = '{high: AccHighW'(high_ri), low: AccLowW'({1'b0, low_ri})};
    assign ir[j] = '{high: AccHighW'(high_ir), low: AccLowW'({1'b0, low_ir})};
  end

  // conj(v) x, one pair sum a part
  split_t pair_re_q[Vectors];
  split_t pair_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      pair_re_q[j] <= '{high: rr[j].high + ii[j].high, low: rr[j].low + ii[j].low};
      pair_im_q[j] <= '{high: ri[j].high - ir[j].high, low: ri[j].low - ir[j].low};
    end
  end

  // accumulators, the low lane seeded with the rounding half on the first sample
  split_t acc_re_q[Vectors];
  split_t acc_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    if (valid_q[PairStage]) begin
      for (int j = 0; j < Vectors; j++) begin
        if (meta_q[PairStage].first) begin
          acc_re_q[j] <= '{high: pair_re_q[j].high, low: RoundHalf + pair_re_q[j].low};
          acc_im_q[j] <= '{high: pair_im_q[j].high, low: RoundHalf + pair_im_q[j].low};
        end else begin
          acc_re_q[j] <= '{
              high: acc_re_q[j].high + pair_re_q[j].high,
              low: acc_re_q[j].low + pair_re_q[j].low
          };
          acc_im_q[j] <= '{
              high: acc_im_q[j].high + pair_im_q[j].high,
              low: acc_im_q[j].low + pair_im_q[j].low
          };
        end
      end
    end
  end

  // floor((P + 2^9) / 2^10) from the two lanes
  logic signed [JoinW-1:0] join_re_q[Vectors];
  logic signed [JoinW-1:0] join_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      join_re_q[j] <= (JoinW'(acc_re_q[j].high) <<< (SplitAt - RoundShift))
                      + JoinW'(acc_re_q[j].low >>> RoundShift);
      join_im_q[j] <= (JoinW'(acc_im_q[j].high) <<< (SplitAt - RoundShift))
                      + JoinW'(acc_im_q[j].low >>> RoundShift);
    end
  end

  // saturation
  function automatic logic [ProjW-1:0] saturate(logic signed [JoinW-1:0] joined);
    if (joined > ProjMax) begin
      return ProjMax[ProjW-1:0];
    end
    if (joined < ProjMin) begin
      return ProjMin[ProjW-1:0];
    end
    return joined[ProjW-1:0];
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
