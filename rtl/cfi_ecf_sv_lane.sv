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

  localparam int unsigned RoundW = ShiftW;

  typedef struct packed {
    logic signed [PartHiW-1:0] hi;
    logic signed [PartLoW-1:0] lo;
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

  function automatic part_t partial(logic signed [OpAW-1:0] a, logic signed [OpBW-1:0] b);
    part_t p;
    p.lo = a * $signed({1'b0, b[BLoW-1:0]});
    p.hi = a * $signed(b[OpBW-1:BLoW]);
    return p;
  endfunction

  function automatic logic signed [RealProdW-1:0] join_parts(part_t p);
    return (RealProdW'(p.hi) <<< BLoW) + RealProdW'(p.lo);
  endfunction

  function automatic logic signed [RoundW-1:0] saturate(logic signed [RoundW-1:0] x,
                                                        cfi_ecf_sv_sat_e sat);
    int unsigned width;
    logic signed [RoundW-1:0] high;
    logic signed [RoundW-1:0] low;
    case (sat)
      SatVec:  width = VecW;
      SatWork: width = WorkW;
      default: width = ProdHW;
    endcase
    high = (RoundW'(1) <<< (width - 1)) - RoundW'(1);
    low  = -(RoundW'(1) <<< (width - 1));
    if (x > high) begin
      return high;
    end else if (x < low) begin
      return low;
    end
    return x;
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
  (* keep *) logic [1:0] cn_use_q;
  logic prod_load_q;
  (* keep *) logic [1:0] conj_a_q;
  (* keep *) logic [1:0] conj_b_q;
  logic lower;

  // lanes below the diagonal read the conjugate of the stored entry, and the lane index is a port so that
  // synthesis builds one lane for all of them
  assign lower = op2_i.row < lane_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_load_q <= 1'b0;
      cn_use_q <= '0;
      prod_load_q <= 1'b0;
      conj_a_q <= '0;
      conj_b_q <= '0;
    end else begin
      part_load_q <= op1_i.kind != OpNone;
      cn_use_q <= {2{op1_i.kind == OpProd}};
      prod_load_q <= op2_i.kind != OpNone;
      conj_a_q <= {2{((op2_i.kind == OpProd) && lower) || (op2_i.kind == OpHDot)}};
      conj_b_q <= {2{(op2_i.kind == OpDot) || (op2_i.kind == OpNorm)}};
    end
  end

  // partial products
  cfi_ecf_sv_opa_t a_use;

  always_comb begin
    a_use = a_q;
    if (cn_use_q[Re]) begin
      a_use.re = OpAW'(cn_i.re);
    end
    if (cn_use_q[Im]) begin
      a_use.im = OpAW'(cn_i.im);
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_load_q) begin
      rr_q <= partial(a_use.re, b_q.re);
      ii_q <= partial(a_use.im, b_q.im);
      ri_q <= partial(a_use.re, b_q.im);
      ir_q <= partial(a_use.im, b_q.re);
    end
  end

  // complex product, with a conjugated A or B operand
  logic signed [ProdW-1:0] re_d;
  logic signed [ProdW-1:0] im_d;

  // the parts and the two real products meet in one carry-save sum of four terms
  always_comb begin
    if (conj_a_q[Re] || conj_b_q[Re]) begin
      re_d = ProdW'(join_parts(rr_q)) + ProdW'(join_parts(ii_q));
    end else begin
      re_d = ProdW'(join_parts(rr_q)) - ProdW'(join_parts(ii_q));
    end
    if (conj_b_q[Im]) begin
      im_d = ProdW'(join_parts(ir_q)) - ProdW'(join_parts(ri_q));
    end else if (conj_a_q[Im]) begin
      im_d = ProdW'(join_parts(ri_q)) - ProdW'(join_parts(ir_q));
    end else begin
      im_d = ProdW'(join_parts(ri_q)) + ProdW'(join_parts(ir_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_load_q) begin
      prod_q.re <= re_d;
      prod_q.im <= im_d;
    end
  end

  assign prod_o = prod_q;

  // accumulate, a subtraction starts from the working column, with the stage 4 decodes registered here and
  // held once for each part as above
  logic accumulate_q;
  (* keep *) logic [1:0] subtract_q;
  (* keep *) logic [1:0] acc_first_q;
  cfi_ecf_sv_acc_t acc_base;
  cfi_ecf_sv_acc_t acc_add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulate_q <= 1'b0;
      subtract_q   <= '0;
      acc_first_q  <= '0;
    end else begin
      accumulate_q <= (op3_i.kind == OpProd) || (op3_i.kind == OpSub) || (op3_i.kind == OpScale) ||
          (op3_i.kind == OpRot);
      subtract_q <= {2{op3_i.kind == OpSub}};
      acc_first_q <= {2{op3_i.first}};
    end
  end

  always_comb begin
    acc_base = acc_q;
    if (acc_first_q[Re]) begin
      acc_base.re = subtract_q[Re] ? AccW'(work_re_q) <<< CoefShift : '0;
    end
    if (acc_first_q[Im]) begin
      acc_base.im = subtract_q[Im] ? AccW'(work_im_q) <<< CoefShift : '0;
    end
    acc_add.re = AccW'(prod_q.re);
    acc_add.im = AccW'(prod_q.im);
  end

  always_ff @(posedge clk_i) begin
    if (accumulate_q) begin
      acc_q.re <= subtract_q[Re] ? acc_base.re - acc_add.re : acc_base.re + acc_add.re;
      acc_q.im <= subtract_q[Im] ? acc_base.im - acc_add.im : acc_base.im + acc_add.im;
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
  logic signed [RoundW-1:0] rnd_re;
  logic signed [RoundW-1:0] rnd_im;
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

  assign rnd_re = (y_re_q + RoundW'(1)) >>> 1;
  assign rnd_im = (y_im_q + RoundW'(1)) >>> 1;
  assign res_re = zero_i ? '0 : ProdHW'(saturate(rnd_re, sat));
  assign res_im = zero_i ? '0 : ProdHW'(saturate(rnd_im, sat));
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
              (cn_use_q[Re] == cn_use_q[Im]) && (conj_a_q[Re] == conj_a_q[Im]) && (conj_b_q[Re] == conj_b_q[Im])
              && (subtract_q[Re] == subtract_q[Im]) && (acc_first_q[Re] == acc_first_q[Im]))
  `CFI_ASSERT(LaneWorkWriteAlone, work_load_i |-> !(post_write && (op7_i.kind == OpSub)))
  `CFI_ASSERT(LaneVectorWriteAlone,
              (v_clear_i || row_write_i) |-> !(post_write && (op7_i.kind == OpScale)))

endmodule
