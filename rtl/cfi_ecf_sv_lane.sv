`include "cfi_assert.svh"

module cfi_ecf_sv_lane
  import cfi_ecf_pkg::*;
  import cfi_ecf_sv_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic              [  LaneIdxW-1:0] lane_i,
    input  cfi_ecf_sv_op_t                     op1_i,
    input  cfi_ecf_sv_op_t                     op2_i,
    input  cfi_ecf_sv_op_t                     op3_i,
    input  cfi_ecf_sv_op_t                     op5_i,
    input  cfi_ecf_sv_op_t                     op7_i,
    input  cfi_ecf_sv_opb_t                    coef_i,
    input  cfi_ecf_sv_opb_t                    bcast_b_i,
    input  cfi_ecf_sv_cn_t                     cn_i,
    input  cfi_ecf_sv_shift_t                  shift_i,
    input  logic                               zero_i,
    input  logic                               work_load_i,
    input  logic              [VectorIdxW-1:0] work_col_i,
    input  logic                               v_clear_i,
    input  logic                               row_write_i,
    input  cfi_ecf_sv_vec_t   [VectorsMax-1:0] row_data_i,
    input  logic              [VectorsMax-1:0] row_keep_i,
    output cfi_ecf_sv_prod_t                   prod_o,
    output logic              [      AccW-1:0] mag_o,
    output cfi_ecf_sv_vec_t   [VectorsMax-1:0] v_row_o,
    output cfi_ecf_sv_wide_t  [VectorsMax-1:0] w_row_o
);

  localparam int unsigned Rows = OpBW + 1;

  // a real product as a sum word and a carry word, modulo 2^ProdW
  typedef struct packed {
    logic [ProdW-1:0] carry;
    logic [ProdW-1:0] sum;
  } part_t;

  // lane registers
  cfi_ecf_sv_vec_t [VectorsMax-1:0] v_q;
  cfi_ecf_sv_wide_t [VectorsMax-1:0] w_q;
  logic signed [WorkW-1:0] work_re_q;
  logic signed [WorkW-1:0] work_im_q;

  // pipeline registers
  cfi_ecf_sv_opa_t a_q;
  cfi_ecf_sv_opb_t b_q;
  part_t rr_q;
  part_t ii_q;
  part_t ri_q;
  part_t ir_q;
  cfi_ecf_sv_prod_t prod_q;
  cfi_ecf_sv_acc_t acc_q;
  cfi_ecf_sv_acc_t hold_q;
  logic signed [ShiftW-1:0] y_re_q;
  logic signed [ShiftW-1:0] y_im_q;

  function automatic cfi_ecf_sv_opa_t vec_to_a(cfi_ecf_sv_vec_t v);
    cfi_ecf_sv_opa_t a;
    a.re = OpAW'(v.re);
    a.im = OpAW'(v.im);
    return a;
  endfunction

  function automatic cfi_ecf_sv_opb_t vec_to_b(cfi_ecf_sv_vec_t v);
    cfi_ecf_sv_opb_t b;
    b.re = OpBW'(v.re);
    b.im = OpBW'(v.im);
    return b;
  endfunction

  // Rows of a signed product. Each row of A is taken as unsigned with its sign bit inverted, and the row of
  // the sign bit of B is inverted as well, so no row is sign extended. The constant word restores the sum.
  function automatic logic [ProdW-1:0] row_bias();
    logic [ProdW-1:0] bias;
    bias = '0;
    for (int i = 0; i < OpBW - 1; i++) begin
      bias = bias - (ProdW'(1) << (OpAW - 1 + i));
    end
    bias = bias + ((ProdW'(1) - (ProdW'(1) << (OpAW - 1))) << (OpBW - 1));
    return bias;
  endfunction

  localparam logic [ProdW-1:0] RowBias = row_bias();

  function automatic logic [Rows-1:0][ProdW-1:0] product_rows(logic signed [OpAW-1:0] a,
                                                              logic signed [OpBW-1:0] b);
    logic [Rows-1:0][ProdW-1:0] rows;
    logic [OpAW-1:0] row;
    for (int i = 0; i < OpBW; i++) begin
      row = a & {OpAW{b[i]}};
      row[OpAW-1] = !row[OpAW-1];
      if (i == OpBW - 1) begin
        row = ~row;
      end
      rows[i] = ProdW'(row) << i;
    end
    rows[OpBW] = RowBias;
    return rows;
  endfunction

  // both words of a real product, negated as ~w + 1 each
  function automatic logic signed [ProdW-1:0] join_parts(part_t p, logic negate);
    return $signed((p.sum ^ {ProdW{negate}}) + (p.carry ^ {ProdW{negate}}) + ProdW'({negate, 1'b0}));
  endfunction

  // The rounded value (y + 1) >>> 1 of width w overflows exactly when y >= 2^w - 1 and underflows when
  // y < -2^w - 1, so both are decided on y beside the rounding add. The largest y wraps in that add and
  // takes the low bound.
  localparam logic signed [ShiftW-1:0] ShiftTop = {1'b0, {(ShiftW - 1) {1'b1}}};

  function automatic logic over_bound(logic signed [ShiftW-1:0] y, int unsigned width);
    return (y >= (ShiftW'(1) <<< width) - ShiftW'(1)) && (y != ShiftTop);
  endfunction

  function automatic logic under_bound(logic signed [ShiftW-1:0] y, int unsigned width);
    return (y < -(ShiftW'(1) <<< width) - ShiftW'(1)) || (y == ShiftTop);
  endfunction

  function automatic logic signed [ProdHW-1:0] high_bound(int unsigned width);
    return (ProdHW'(1) <<< (width - 1)) - ProdHW'(1);
  endfunction

  function automatic logic signed [ProdHW-1:0] low_bound(int unsigned width);
    return -(ProdHW'(1) <<< (width - 1));
  endfunction

  // operand select
  cfi_ecf_sv_opa_t a_d;
  cfi_ecf_sv_opb_t b_d;
  cfi_ecf_sv_opa_t work_a;

  assign work_a.re = OpAW'(work_re_q);
  assign work_a.im = OpAW'(work_im_q);

  always_comb begin
    a_d = work_a;
    b_d = bcast_b_i;
    unique case (op1_i.kind)
      OpProd: begin
        a_d = '0;
      end
      OpSub: begin
        a_d = vec_to_a(v_q[op1_i.index]);
        b_d = coef_i;
      end
      OpDot: begin
        b_d = vec_to_b(v_q[op1_i.index]);
      end
      OpNorm: begin
        b_d.re = OpBW'(work_re_q);
        b_d.im = OpBW'(work_im_q);
      end
      OpHDot: begin
        a_d = vec_to_a(v_q[op1_i.index]);
        b_d.re = w_q[op1_i.col].re;
        b_d.im = w_q[op1_i.col].im;
      end
      OpRot: begin
        a_d = vec_to_a(v_q[op1_i.index]);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (op1_i.kind != OpNone) begin
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  // Decodes of stages 2 and 3 are registered in the lane a cycle early, so that no solver flop drives the
  // selects and enables of every lane. The selects are held once for the real and once for the imaginary
  // part, each half driving one half of the datapath, and the keep stops synthesis from joining the copies.
  localparam int unsigned Re = 0;
  localparam int unsigned Im = 1;

  logic part_load_q;
  logic prod_load_q;
  (* keep *) logic [1:0] conj_a_q;
  (* keep *) logic [1:0] conj_b_q;
  (* keep *) logic [1:0] negate_q;
  logic lower;

  // lanes below the diagonal read the conjugate of the stored entry, and the lane index is a port so that
  // synthesis builds one lane for all of them
  assign lower = op2_i.row < lane_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_load_q <= 1'b0;
      prod_load_q <= 1'b0;
      conj_a_q <= '0;
      conj_b_q <= '0;
      negate_q <= '0;
    end else begin
      part_load_q <= op1_i.kind != OpNone;
      prod_load_q <= op2_i.kind != OpNone;
      conj_a_q <= {2{((op2_i.kind == OpProd) && lower) || (op2_i.kind == OpHDot)}};
      conj_b_q <= {2{(op2_i.kind == OpDot) || (op2_i.kind == OpNorm)}};
      negate_q <= {2{op2_i.kind == OpSub}};
    end
  end

  // The correlation store sends zero outside a product of Cn, and the A register holds zero in one, so an or
  // takes the place of a select in front of the products.
  cfi_ecf_sv_opa_t a_use;

  assign a_use.re = a_q.re | OpAW'(cn_i.re);
  assign a_use.im = a_q.im | OpAW'(cn_i.im);

  // the four real products, each reduced to two words in full adders
  part_t rr_d;
  part_t ii_d;
  part_t ri_d;
  part_t ir_d;

  cfi_ecf_flt_csa #(
      .Width (ProdW),
      .Inputs(Rows)
  ) u_csa_rr (
      .word_i (product_rows(a_use.re, b_q.re)),
      .sum_o  (rr_d.sum),
      .carry_o(rr_d.carry)
  );

  cfi_ecf_flt_csa #(
      .Width (ProdW),
      .Inputs(Rows)
  ) u_csa_ii (
      .word_i (product_rows(a_use.im, b_q.im)),
      .sum_o  (ii_d.sum),
      .carry_o(ii_d.carry)
  );

  cfi_ecf_flt_csa #(
      .Width (ProdW),
      .Inputs(Rows)
  ) u_csa_ri (
      .word_i (product_rows(a_use.re, b_q.im)),
      .sum_o  (ri_d.sum),
      .carry_o(ri_d.carry)
  );

  cfi_ecf_flt_csa #(
      .Width (ProdW),
      .Inputs(Rows)
  ) u_csa_ir (
      .word_i (product_rows(a_use.im, b_q.re)),
      .sum_o  (ir_d.sum),
      .carry_o(ir_d.carry)
  );

  always_ff @(posedge clk_i) begin
    if (part_load_q) begin
      rr_q <= rr_d;
      ii_q <= ii_d;
      ri_q <= ri_d;
      ir_q <= ir_d;
    end
  end

  // Complex product, with a conjugated A or B operand. A subtraction takes the negated product, which the
  // lane sum tree never reads, so that the accumulator only adds.
  logic signed [ProdW-1:0] re_d;
  logic signed [ProdW-1:0] im_d;

  // The words of the two real products meet in one carry-save sum of four terms. The sum wraps modulo
  // 2^ProdW like the words, and the complex product fits in ProdW bits, so it is exact.
  assign re_d = join_parts(rr_q, negate_q[Re]) +
      join_parts(ii_q, !(conj_a_q[Re] || conj_b_q[Re] || negate_q[Re]));
  assign im_d = join_parts(ri_q, conj_b_q[Im] || negate_q[Im]) +
      join_parts(ir_q, conj_a_q[Im] || negate_q[Im]);

  always_ff @(posedge clk_i) begin
    if (prod_load_q) begin
      prod_q.re <= re_d;
      prod_q.im <= im_d;
    end
  end

  assign prod_o = prod_q;

  // Accumulate, a subtraction starts from the working column. The stage 4 decodes are registered here and
  // held once for every quarter of each part, because one copy a part drove 64 bit selects and was the
  // slowest start of a path into the accumulator.
  localparam int unsigned BaseCopies = 4;
  localparam int unsigned BaseSliceW = AccW / BaseCopies;

  logic accumulate_q;
  (* keep *) logic [2*BaseCopies-1:0] subtract_q;
  (* keep *) logic [2*BaseCopies-1:0] acc_first_q;
  cfi_ecf_sv_acc_t acc_base;
  cfi_ecf_sv_acc_t acc_add;
  logic signed [AccW-1:0] work_re_base;
  logic signed [AccW-1:0] work_im_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulate_q <= 1'b0;
      subtract_q   <= '0;
      acc_first_q  <= '0;
    end else begin
      accumulate_q <= (op3_i.kind == OpProd) || (op3_i.kind == OpSub) || (op3_i.kind == OpScale) ||
          (op3_i.kind == OpRot);
      subtract_q <= {2 * BaseCopies{op3_i.kind == OpSub}};
      acc_first_q <= {2 * BaseCopies{op3_i.first}};
    end
  end

  assign work_re_base = AccW'(work_re_q) <<< CoefShift;
  assign work_im_base = AccW'(work_im_q) <<< CoefShift;

  always_comb begin
    acc_base = acc_q;
    for (int bit_index = 0; bit_index < AccW; bit_index++) begin
      if (acc_first_q[Re*BaseCopies+bit_index/BaseSliceW]) begin
        acc_base.re[bit_index] = subtract_q[Re*BaseCopies+bit_index/BaseSliceW] && work_re_base[bit_index];
      end
      if (acc_first_q[Im*BaseCopies+bit_index/BaseSliceW]) begin
        acc_base.im[bit_index] = subtract_q[Im*BaseCopies+bit_index/BaseSliceW] && work_im_base[bit_index];
      end
    end
    acc_add.re = AccW'(prod_q.re);
    acc_add.im = AccW'(prod_q.im);
  end

  always_ff @(posedge clk_i) begin
    if (accumulate_q) begin
      acc_q.re <= acc_base.re + acc_add.re;
      acc_q.im <= acc_base.im + acc_add.im;
    end
  end

  // magnitude bits for the column exponent, and the hold for the rounding
  assign mag_o = (acc_q.re ^ {AccW{acc_q.re[AccW-1]}}) | (acc_q.im ^ {AccW{acc_q.im[AccW-1]}});

  always_ff @(posedge clk_i) begin
    if (op5_i.last && (op5_i.kind != OpNone)) begin
      hold_q <= acc_q;
    end
  end

  // shift by s - 1 and round the last bit, so s <= 0 is an exact left shift
  always_ff @(posedge clk_i) begin
    if (shift_i.left) begin
      y_re_q <= ShiftW'(hold_q.re) <<< shift_i.amount;
      y_im_q <= ShiftW'(hold_q.im) <<< shift_i.amount;
    end else begin
      y_re_q <= ShiftW'(hold_q.re) >>> shift_i.amount;
      y_im_q <= ShiftW'(hold_q.im) >>> shift_i.amount;
    end
  end

  cfi_ecf_sv_sat_e sat;
  logic signed [ProdHW-1:0] high;
  logic signed [ProdHW-1:0] low;
  logic [1:0] over;
  logic [1:0] under;
  logic signed [ProdHW-1:0] rnd_re;
  logic signed [ProdHW-1:0] rnd_im;
  logic signed [ProdHW-1:0] res_re;
  logic signed [ProdHW-1:0] res_im;
  logic post_write;

  always_comb begin
    unique case (op7_i.kind)
      OpScale, OpRot: sat = SatVec;
      OpProd:         sat = op7_i.ritz ? SatProdH : SatWork;
      default:        sat = SatWork;
    endcase
  end

  always_comb begin
    unique case (sat)
      SatVec: begin
        high  = high_bound(VecW);
        low   = low_bound(VecW);
        over  = {over_bound(y_im_q, VecW), over_bound(y_re_q, VecW)};
        under = {under_bound(y_im_q, VecW), under_bound(y_re_q, VecW)};
      end
      SatWork: begin
        high  = high_bound(WorkW);
        low   = low_bound(WorkW);
        over  = {over_bound(y_im_q, WorkW), over_bound(y_re_q, WorkW)};
        under = {under_bound(y_im_q, WorkW), under_bound(y_re_q, WorkW)};
      end
      default: begin
        high  = high_bound(ProdHW);
        low   = low_bound(ProdHW);
        over  = {over_bound(y_im_q, ProdHW), over_bound(y_re_q, ProdHW)};
        under = {under_bound(y_im_q, ProdHW), under_bound(y_re_q, ProdHW)};
      end
    endcase
  end

  // rounding of the bits that a result inside the bounds keeps
  assign rnd_re = ProdHW'((y_re_q[ProdHW:0] + (ProdHW + 1)'(1)) >> 1);
  assign rnd_im = ProdHW'((y_im_q[ProdHW:0] + (ProdHW + 1)'(1)) >> 1);
  assign res_re = zero_i ? '0 : over[Re] ? high : under[Re] ? low : rnd_re;
  assign res_im = zero_i ? '0 : over[Im] ? high : under[Im] ? low : rnd_im;
  assign post_write = op7_i.last && ((op7_i.kind == OpProd) || (op7_i.kind == OpSub) ||
                                      (op7_i.kind == OpScale) || (op7_i.kind == OpRot));

  // lane registers
  always_ff @(posedge clk_i) begin
    if (v_clear_i) begin
      v_q <= '0;
    end else if (row_write_i) begin
      for (int j = 0; j < VectorsMax; j++) begin
        if (row_keep_i[j]) begin
          v_q[j].re <= VecW'(w_q[j].re);
          v_q[j].im <= VecW'(w_q[j].im);
        end else begin
          v_q[j] <= row_data_i[j];
        end
      end
    end else if (post_write && (op7_i.kind == OpScale)) begin
      v_q[op7_i.col].re <= VecW'(res_re);
      v_q[op7_i.col].im <= VecW'(res_im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_write && ((op7_i.kind == OpProd) || (op7_i.kind == OpRot))) begin
      w_q[op7_i.col].re <= ProdHW'(res_re);
      w_q[op7_i.col].im <= ProdHW'(res_im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (work_load_i) begin
      work_re_q <= WorkW'(w_q[work_col_i].re);
      work_im_q <= WorkW'(w_q[work_col_i].im);
    end else if (post_write && (op7_i.kind == OpSub)) begin
      work_re_q <= WorkW'(res_re);
      work_im_q <= WorkW'(res_im);
    end
  end

  logic unused_op;

  assign unused_op = ^{op1_i, op2_i, op3_i, op5_i, op7_i};
  assign v_row_o   = v_q;
  assign w_row_o   = w_q;

  `CFI_ASSERT(LaneSelectCopies,
              (conj_a_q[Re] == conj_a_q[Im]) && (conj_b_q[Re] == conj_b_q[Im]) &&
              (negate_q[Re] == negate_q[Im]) && ((subtract_q == '0) || (subtract_q == '1)) &&
              ((acc_first_q == '0) || (acc_first_q == '1)))
  `CFI_ASSERT(LaneOperandZero,
              part_load_q |-> (op2_i.kind == OpProd) ? (a_q == '0) : (cn_i == '0))
  `CFI_ASSERT(LaneWorkWriteAlone, work_load_i |-> !(post_write && (op7_i.kind == OpSub)))
  `CFI_ASSERT(LaneVectorWriteAlone,
              (v_clear_i || row_write_i) |-> !(post_write && (op7_i.kind == OpScale)))

endmodule
