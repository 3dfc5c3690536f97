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

  localparam int unsigned ProductW = BasisW + SampleW;
  localparam int unsigned PairW = ProductW + 1;
  localparam int unsigned AccW = PairW + FrameIdxW;
  localparam int unsigned RoundShift = BasisFrac - ProjFrac;
  localparam int unsigned ShiftedW = AccW - RoundShift;
  localparam logic signed [AccW-1:0] RoundHalf = AccW'(1) <<< (RoundShift - 1);
  localparam logic signed [ShiftedW-1:0] ProjMax = (ShiftedW'(1) <<< (ProjW - 1)) - 1;
  localparam logic signed [ShiftedW-1:0] ProjMin = -(ShiftedW'(1) <<< (ProjW - 1));
  localparam int unsigned MultStages = 2;
  localparam int unsigned PairStage = MultStages + 1;
  localparam int unsigned AccStage = PairStage + 1;

  typedef struct packed {
    logic first;
    logic last;
    logic [SlotW-1:0] slot;
  } meta_t;

  logic [AccStage:0] valid_q;
  meta_t meta_q[AccStage+1];
  logic [RowW-1:0] row_q;
  cfi_ecf_iq_t x_q;

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[AccStage-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= '{first: first_i, last: last_i, slot: slot_i};
    for (int stage = 1; stage <= AccStage; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // vectors at or above the rank are cleared, so their coefficients come out zero
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      row_q[BasisWordW*j+:BasisWordW] <= (j < int'(rank_i)) ? row_i[BasisWordW*j+:BasisWordW] : '0;
    end
    x_q <= x_i;
  end

  // four products a vector
  logic signed [ProductW-1:0] rr[Vectors];
  logic signed [ProductW-1:0] ii[Vectors];
  logic signed [ProductW-1:0] ri[Vectors];
  logic signed [ProductW-1:0] ir[Vectors];

  for (genvar j = 0; j < Vectors; j++) begin : gen_vector
    logic signed [BasisW-1:0] v_re;
    logic signed [BasisW-1:0] v_im;

    assign v_re = row_q[BasisWordW*j+:BasisW];
    assign v_im = row_q[BasisWordW*j+BasisW+:BasisW];

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(SampleW),
        .LowW  (SampleW / 2)
    ) u_mult_rr (
        .clk_i    (clk_i),
        .a_i      (v_re),
        .b_i      (x_q.i),
        .product_o(rr[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(SampleW),
        .LowW  (SampleW / 2)
    ) u_mult_ii (
        .clk_i    (clk_i),
        .a_i      (v_im),
        .b_i      (x_q.q),
        .product_o(ii[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(SampleW),
        .LowW  (SampleW / 2)
    ) u_mult_ri (
        .clk_i    (clk_i),
        .a_i      (v_re),
        .b_i      (x_q.q),
        .product_o(ri[j])
    );

    cfi_ecf_flt_mult #(
        .WidthA(BasisW),
        .WidthB(SampleW),
        .LowW  (SampleW / 2)
    ) u_mult_ir (
        .clk_i    (clk_i),
        .a_i      (v_im),
        .b_i      (x_q.i),
        .product_o(ir[j])
    );
  end

  // conj(v) x, one pair sum a part
  logic signed [PairW-1:0] pair_re_q[Vectors];
  logic signed [PairW-1:0] pair_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Vectors; j++) begin
      pair_re_q[j] <= PairW'(rr[j]) + PairW'(ii[j]);
      pair_im_q[j] <= PairW'(ri[j]) - PairW'(ir[j]);
    end
  end

  // accumulators, seeded with the rounding half on the first sample
  logic signed [AccW-1:0] acc_re_q[Vectors];
  logic signed [AccW-1:0] acc_im_q[Vectors];

  always_ff @(posedge clk_i) begin
    if (valid_q[PairStage]) begin
      for (int j = 0; j < Vectors; j++) begin
        acc_re_q[j] <= (meta_q[PairStage].first ? RoundHalf : acc_re_q[j]) + AccW'(pair_re_q[j]);
        acc_im_q[j] <= (meta_q[PairStage].first ? RoundHalf : acc_im_q[j]) + AccW'(pair_im_q[j]);
      end
    end
  end

  // floor((P + 2^5) / 2^6) and saturation
  function automatic logic [ProjW-1:0] saturate(logic signed [AccW-1:0] acc);
    logic signed [ShiftedW-1:0] shifted;
    shifted = ShiftedW'(acc >>> RoundShift);
    if (shifted > ProjMax) begin
      return ProjMax[ProjW-1:0];
    end
    if (shifted < ProjMin) begin
      return ProjMin[ProjW-1:0];
    end
    return shifted[ProjW-1:0];
  endfunction

  always_comb begin
    for (int j = 0; j < Vectors; j++) begin
      c_o[j] = {saturate(acc_im_q[j]), saturate(acc_re_q[j])};
    end
  end

  assign done_o = valid_q[AccStage] && meta_q[AccStage].last;
  assign done_slot_o = meta_q[AccStage].slot;

  `CFI_ASSERT(ProjRankLegal, valid_i |-> rank_i <= RankW'(Vectors))
  `CFI_ASSERT(ProjDoneKnown, !$isunknown(done_o))

endmodule
