`include "cfi_assert.svh"

module cfi_ecf_solver
  import cfi_ecf_pkg::*;
  import cfi_ecf_sv_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         enable_i,
    output logic                                         store_free_o,
    input  logic                                         col_write_i,
    input  logic             [ FrameIdxW-1:0]            col_index_i,
    input  cfi_ecf_corr_t    [ FramesMax-1:0]            col_data_i,
    input  logic                                         col_last_i,
    input  logic             [    TraceW-1:0]            col_trace_i,
    input  cfi_ecf_cfg_t                                 col_cfg_i,
    output logic                                         start_read_o,
    output logic             [StartAddrW-1:0]            start_addr_o,
    input  logic                                         start_grant_i,
    input  logic             [ StartRowW-1:0]            start_data_i,
    output logic                                         start_release_o,
    output logic                                         start_release_page_o,
    output logic                                         basis_write_o,
    output logic                                         basis_page_o,
    output logic             [BasisAddrW-1:0]            basis_addr_o,
    output logic             [ BasisRowW-1:0]            basis_data_o,
    input  logic                                         page_release_i,
    input  logic                                         page_release_page_i,
    output logic                                         publish_valid_o,
    input  logic                                         publish_ready_i,
    output cfi_ecf_publish_t                             publish_o,
    output logic                                         status_valid_o,
    output cfi_ecf_status_t                              status_o,
    output logic             [VectorsMax-1:0][RitzW-1:0] ritz_o,
    output logic                                         warm_valid_o
);

  localparam int unsigned TraceLenW = $clog2(TraceW + 1);
  localparam int unsigned OrLenW = $clog2(AccW + 1);
  localparam int unsigned RoundSumW = SumW + 1;

  function automatic logic [OrLenW-1:0] or_len(logic [AccW-1:0] x);
    logic [OrLenW-1:0] len;
    len = '0;
    for (int b = 0; b < AccW; b++) begin
      if (x[b]) begin
        len = OrLenW'(b + 1);
      end
    end
    return len;
  endfunction

  function automatic logic [TraceLenW-1:0] trace_len(logic [TraceW-1:0] x);
    logic [TraceLenW-1:0] len;
    len = '0;
    for (int b = 0; b < TraceW; b++) begin
      if (x[b]) begin
        len = TraceLenW'(b + 1);
      end
    end
    return len;
  endfunction

  function automatic logic [VectorsW-1:0] count_ones(logic [VectorsMax-1:0] x);
    logic [VectorsW-1:0] count;
    count = '0;
    for (int j = 0; j < VectorsMax; j++) begin
      count = count + VectorsW'(x[j]);
    end
    return count;
  endfunction

  // rounding of a lane sum, then saturation
  function automatic logic signed [HW-1:0] round_sum(logic signed [SumW-1:0] x, int unsigned shift,
                                                     int unsigned width);
    logic signed [RoundSumW-1:0] r;
    logic signed [RoundSumW-1:0] high;
    logic signed [RoundSumW-1:0] low;
    r = (RoundSumW'(x) + (RoundSumW'(1) <<< (shift - 1))) >>> shift;
    high = (RoundSumW'(1) <<< (width - 1)) - RoundSumW'(1);
    low = -(RoundSumW'(1) <<< (width - 1));
    if (r > high) begin
      r = high;
    end else if (r < low) begin
      r = low;
    end
    return HW'(r);
  endfunction

  // correlation handover
  logic last_write;
  logic store_free_q;
  logic pending_q;
  cfi_ecf_cfg_t pending_cfg_q;
  logic [TraceW-1:0] pending_trace_q;
  logic [FrameIdxW-1:0] col_expect_q;

  // solve
  cfi_ecf_sv_state_e state;
  cfi_ecf_sv_op_t op;
  logic work_load;
  logic [VectorIdxW-1:0] work_col;
  logic jacobi_start;
  logic start_go;
  logic publish_done;
  logic load_done;
  logic rows_done;
  cfi_ecf_cfg_t cfg_q;
  logic [TraceW-1:0] trace_q;
  logic signed [ExpW-1:0] exp_q;
  logic signed [ExpW-1:0] exp_report_q;
  logic [TraceNW-1:0] trace_n_q;
  logic first_q;

  // warm start
  logic warm_q;
  logic use_warm_q;
  logic [FramesW-1:0] warm_frames_q;
  logic [VectorsW-1:0] warm_vectors_q;
  cfi_ecf_start_mode_e warm_mode_q;
  logic [VectorsW-1:0] warm_zero_q;

  // start rows
  logic [FramesW-1:0] request_q;
  logic data_valid_q;
  logic [LaneIdxW-1:0] data_row_q;
  cfi_ecf_sv_vec_t [VectorsMax-1:0] start_row;
  logic [VectorsMax-1:0] row_keep;

  // lanes
  cfi_ecf_sv_op_t op_q[1:Stages];
  cfi_ecf_sv_opb_t coef_q;
  cfi_ecf_sv_opb_t bcast_b_q;
  cfi_ecf_sv_cn_t [Lanes-1:0] cn;
  cfi_ecf_sv_shift_t shift_q;
  logic zero_q;
  cfi_ecf_sv_prod_t [Lanes-1:0] prod;
  logic [Lanes-1:0][AccW-1:0] mag;
  cfi_ecf_sv_vec_t [Lanes-1:0][VectorsMax-1:0] v_row;
  cfi_ecf_sv_wide_t [Lanes-1:0][VectorsMax-1:0] w_row;

  // column exponents, coefficients and norms
  logic signed [ColExpW-1:0] col_exp_q[VectorsMax];
  logic [VectorsMax-1:0] zeroed_q;
  logic [VectorsW-1:0] zero_count;
  logic tree_valid;
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  logic rsqrt_valid;
  logic [RsqrtMantW-1:0] rsqrt_mant;
  logic signed [RsqrtExpW-1:0] rsqrt_exp;
  logic signed [RsqrtExpW-1:0] rexp_q;

  // rayleigh-ritz
  logic h_write_q;
  logic [VectorIdxW-1:0] h_row_q;
  logic [VectorIdxW-1:0] h_col_q;
  logic signed [HW-1:0] h_re_q;
  logic signed [HW-1:0] h_im_q;
  logic jacobi_busy;
  logic jacobi_done;
  logic [VectorsMax-1:0][VectorsMax-1:0][BasisWordW-1:0] jacobi_q;
  logic [VectorsMax-1:0][VectorIdxW-1:0] jacobi_order;
  logic [VectorsMax-1:0][RitzW-1:0] jacobi_ritz;
  logic [VectorsW-1:0] jacobi_zero_count;
  logic [RankW-1:0] jacobi_rank;

  // publication
  logic [Pages-1:0] page_used_q;
  logic page_next_q;
  logic [LaneIdxW-1:0] row_q;
  logic row_go;
  logic basis_write_q;
  logic [BasisAddrW-1:0] basis_addr_q;
  cfi_ecf_sv_vec_t [VectorsMax-1:0] basis_row_q;

  // handover
  assign last_write = col_write_i && col_last_i;
  assign start_go = (pending_q || last_write) &&
                    ((state == SeqIdle) || ((state == SeqPublish) && publish_done));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_free_q <= 1'b1;
      pending_q    <= 1'b0;
      col_expect_q <= '0;
    end else begin
      if (last_write) begin
        store_free_q <= 1'b0;
      end else if (op.kind == OpProd && op.ritz && op.last && (op.col == VectorIdxW'(cfg_q.vectors - 1))) begin
        store_free_q <= 1'b1;
      end
      if (last_write && !start_go) begin
        pending_q <= 1'b1;
      end else if (start_go) begin
        pending_q <= 1'b0;
      end
      if (col_write_i) begin
        col_expect_q <= col_last_i ? '0 : col_expect_q + FrameIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_write) begin
      pending_cfg_q   <= col_cfg_i;
      pending_trace_q <= col_trace_i;
    end
  end

  assign store_free_o = store_free_q;

  // block start, exponent and normalized trace
  logic [TraceLenW-1:0] len;
  logic signed [ExpW-1:0] exp_d;
  logic signed [ExpW-1:0] exp_report_d;
  logic [TraceW:0] trace_n_d;

  always_comb begin
    len = trace_len(trace_q);
    exp_d = (len == '0) ? '0 : ExpW'($signed({1'b0, len}) - BlockExpMin);
    exp_report_d = (len == '0) ? '0 : ExpW'($signed({1'b0, len}) - ReportExpMin);
    if (exp_d > 0) begin
      trace_n_d = ({1'b0, trace_q} + ((TraceW + 1)'(1) << (exp_d - 1))) >> exp_d;
    end else begin
      trace_n_d = {1'b0, trace_q} << (-exp_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= start_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_go) begin
      cfg_q   <= pending_q ? pending_cfg_q : col_cfg_i;
      trace_q <= pending_q ? pending_trace_q : col_trace_i;
    end
    if (first_q) begin
      exp_q        <= exp_d;
      exp_report_q <= exp_report_d;
      trace_n_q    <= TraceNW'(trace_n_d);
    end
  end

  // warm-valid flag and the warm result's configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q         <= 1'b0;
      use_warm_q     <= 1'b0;
      warm_frames_q  <= '0;
      warm_vectors_q <= '0;
      warm_mode_q    <= StartLoaded;
      warm_zero_q    <= '0;
    end else begin
      warm_q <= enable_i && (warm_q || publish_done);
      if (publish_done) begin
        warm_frames_q  <= cfg_q.frames;
        warm_vectors_q <= cfg_q.vectors;
        warm_mode_q    <= cfg_q.start_mode;
        warm_zero_q    <= zero_count;
      end
      if (first_q) begin
        use_warm_q <= (cfg_q.start_mode == StartWarm) && warm_q && (warm_frames_q == cfg_q.frames) &&
                      (warm_vectors_q == cfg_q.vectors) && (warm_mode_q == StartWarm);
      end
    end
  end

  assign warm_valid_o = warm_q;

  // start rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q    <= '0;
      data_valid_q <= 1'b0;
      data_row_q   <= '0;
    end else begin
      if (start_go) begin
        request_q <= '0;
      end else if (start_read_o && start_grant_i) begin
        request_q <= request_q + FramesW'(1);
      end
      data_valid_q <= start_read_o && start_grant_i;
      data_row_q   <= LaneIdxW'(request_q);
    end
  end

  assign start_read_o = (state == SeqLoad) && (request_q < cfg_q.frames);
  assign start_addr_o = {cfg_q.start_page, LaneIdxW'(request_q)};
  assign load_done = data_valid_q && (data_row_q == LaneIdxW'(cfg_q.frames - FramesW'(1)));

  for (genvar j = 0; j < VectorsMax; j++) begin : gen_start
    assign start_row[j].re = {start_data_i[StartWordW*j+:StartW], (BasisFrac - StartFrac)'(0)};
    assign start_row[j].im = {
      start_data_i[StartWordW*j+StartW+:StartW], (BasisFrac - StartFrac)'(0)
    };
    assign row_keep[j] = use_warm_q && (VectorsW'(j) < warm_vectors_q - warm_zero_q);
  end

  // sequencer
  cfi_ecf_sv_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_go),
      .frames_i      (cfg_q.frames),
      .vectors_i     (cfg_q.vectors),
      .iters_i       (cfg_q.iters),
      .load_done_i   (load_done),
      .jacobi_done_i (jacobi_done),
      .rows_done_i   (rows_done),
      .publish_done_i(publish_done),
      .state_o       (state),
      .op_o          (op),
      .work_load_o   (work_load),
      .work_col_o    (work_col),
      .jacobi_start_o(jacobi_start)
  );

  // operation pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= Stages; s++) begin
        op_q[s] <= OpIdle;
      end
    end else begin
      op_q[1] <= op;
      for (int s = 2; s <= Stages; s++) begin
        op_q[s] <= op_q[s-1];
      end
    end
  end

  // broadcast operands; a subtraction takes its coefficient straight from the lane sum
  cfi_ecf_sv_vec_t v_pick;
  logic [BasisWordW-1:0] q_pick;

  assign v_pick = v_row[op.row][op.col];
  assign q_pick = jacobi_q[op.index][jacobi_order[op.col]];

  always_ff @(posedge clk_i) begin
    coef_q.re <= OpBW'(round_sum(sum_re, CoefShift, CoefW));
    coef_q.im <= OpBW'(round_sum(sum_im, CoefShift, CoefW));
    unique case (op.kind)
      OpScale: begin
        bcast_b_q.re <= OpBW'({1'b0, rsqrt_mant});
        bcast_b_q.im <= '0;
      end
      OpRot: begin
        bcast_b_q.re <= OpBW'($signed(q_pick[BasisW-1:0]));
        bcast_b_q.im <= OpBW'($signed(q_pick[BasisWordW-1:BasisW]));
      end
      default: begin
        bcast_b_q.re <= OpBW'(v_pick.re);
        bcast_b_q.im <= OpBW'(v_pick.im);
      end
    endcase
  end

  // correlation store
  cfi_ecf_sv_cstore u_cstore (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .col_write_i(col_write_i),
      .col_index_i(col_index_i),
      .col_data_i (col_data_i),
      .check_i    (first_q),
      .read_i     (op.kind == OpProd),
      .read_col_i (op.row),
      .exp_i      (exp_q),
      .frames_i   (cfg_q.frames),
      .cn_o       (cn)
  );

  // lanes
  for (genvar t = 0; t < Lanes; t++) begin : gen_lane
    cfi_ecf_sv_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_i     (LaneIdxW'(t)),
        .op1_i      (op_q[1]),
        .op2_i      (op_q[2]),
        .op3_i      (op_q[3]),
        .op5_i      (op_q[5]),
        .op7_i      (op_q[7]),
        .coef_i     (coef_q),
        .bcast_b_i  (bcast_b_q),
        .cn_i       (cn[t]),
        .shift_i    (shift_q),
        .zero_i     (zero_q),
        .work_load_i(work_load),
        .work_col_i (work_col),
        .v_clear_i  (first_q),
        .row_write_i(data_valid_q && (data_row_q == LaneIdxW'(t))),
        .row_data_i (start_row),
        .row_keep_i (row_keep),
        .prod_o     (prod[t]),
        .mag_o      (mag[t]),
        .v_row_o    (v_row[t]),
        .w_row_o    (w_row[t])
    );
  end

  // column exponent and the rounding shift of each accumulation
  logic [AccW-1:0] mag_or;
  logic signed [ColExpW-1:0] col_shift;
  cfi_ecf_sv_shift_t shift_d;
  logic signed [ColExpW-1:0] shift_value;

  always_comb begin
    mag_or = '0;
    for (int t = 0; t < Lanes; t++) begin
      mag_or = mag_or | mag[t];
    end
  end

  assign col_shift = ColExpW'(or_len(mag_or)) - ColExpW'(ColTarget);

  always_comb begin
    unique case (op_q[5].kind)
      OpScale: shift_value = -ColExpW'(rexp_q) - ColExpW'(CoefShift);
      OpRot:   shift_value = ColExpW'(RotShift);
      OpProd:  shift_value = op_q[5].ritz ? ColExpW'(ProdHShift) : col_shift;
      default: shift_value = col_shift;
    endcase
    shift_d.left   = shift_value < 1;
    shift_d.amount = shift_d.left ? ShiftAmtW'(1 - shift_value) : ShiftAmtW'(shift_value - 1);
  end

  always_ff @(posedge clk_i) begin
    shift_q <= shift_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= 1'b0;
    end else begin
      unique case (op_q[6].kind)
        OpScale: zero_q <= zeroed_q[op_q[6].col];
        OpRot:   zero_q <= VectorsW'(op_q[6].col) >= cfg_q.vectors - zero_count;
        default: zero_q <= 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_q[5].last && (op_q[5].kind == OpProd) && !op_q[5].ritz) begin
      col_exp_q[op_q[5].col] <= col_shift;
    end else if (op_q[5].last && (op_q[5].kind == OpSub)) begin
      col_exp_q[op_q[5].col] <= col_exp_q[op_q[5].col] + col_shift - ColExpW'(CoefShift);
    end
  end

  // sums over the lanes
  cfi_ecf_sv_tree u_tree (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i ((op_q[4].kind == OpDot) || (op_q[4].kind == OpNorm) || (op_q[4].kind == OpHDot)),
      .prod_i  (prod),
      .valid_o (tree_valid),
      .sum_re_o(sum_re),
      .sum_im_o(sum_im)
  );

  // floor on the squared norm, S < 2^max(F, 0)
  logic signed [ColExpW:0] floor_exp;
  logic below_floor;

  assign floor_exp = ColExpW'(FloorBase) - (col_exp_q[op_q[9].col] <<< 1);

  always_comb begin
    if (floor_exp <= 0) begin
      below_floor = sum_re == '0;
    end else if (floor_exp >= (ColExpW + 1)'(NormW)) begin
      below_floor = 1'b1;
    end else begin
      below_floor = (sum_re >>> floor_exp) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroed_q <= '0;
    end else if (op_q[9].kind == OpNorm) begin
      zeroed_q[op_q[9].col] <= below_floor;
    end
  end

  assign zero_count = count_ones(zeroed_q & ((VectorsMax)'(1) << cfg_q.vectors) - (VectorsMax)'(1));

  // reciprocal square root of the squared norm
  cfi_ecf_rsqrt u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_q[9].kind == OpNorm),
      .x_i    (RsqrtInW'($unsigned(sum_re))),
      .valid_o(rsqrt_valid),
      .mant_o (rsqrt_mant),
      .exp_o  (rsqrt_exp)
  );

  always_ff @(posedge clk_i) begin
    if (rsqrt_valid) begin
      rexp_q <= rsqrt_exp;
    end
  end

  // entries of h
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_write_q <= 1'b0;
    end else begin
      h_write_q <= op_q[9].kind == OpHDot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_q[9].kind == OpHDot) begin
      h_row_q <= op_q[9].index;
      h_col_q <= op_q[9].col;
      h_re_q  <= round_sum(sum_re, HShift, HW);
      h_im_q  <= (op_q[9].index == op_q[9].col) ? '0 : round_sum(sum_im, HShift, HW);
    end
  end

  cfi_ecf_jacobi u_jacobi (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .h_write_i   (h_write_q),
      .h_row_i     (h_row_q),
      .h_col_i     (h_col_q),
      .h_re_i      (h_re_q),
      .h_im_i      (h_im_q),
      .start_i     (jacobi_start),
      .zero_i      (zeroed_q),
      .trace_i     (trace_n_q),
      .cfg_i       (cfg_q),
      .busy_o      (jacobi_busy),
      .done_o      (jacobi_done),
      .q_o         (jacobi_q),
      .order_o     (jacobi_order),
      .ritz_o      (jacobi_ritz),
      .zero_count_o(jacobi_zero_count),
      .rank_o      (jacobi_rank)
  );

  // basis rows, into the next page once the filter has released it
  assign row_go = (state == SeqRows) && !page_used_q[page_next_q];
  assign rows_done = row_go && (row_q == LaneIdxW'(cfg_q.frames - FramesW'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q         <= '0;
      basis_write_q <= 1'b0;
      basis_addr_q  <= '0;
    end else begin
      basis_write_q <= row_go;
      if (row_go) begin
        basis_addr_q <= BasisAddrW'(row_q);
        row_q        <= rows_done ? '0 : row_q + LaneIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_go) begin
      for (int j = 0; j < VectorsMax; j++) begin
        if (VectorsW'(j) < cfg_q.vectors) begin
          basis_row_q[j].re <= VecW'(w_row[row_q][j].re);
          basis_row_q[j].im <= VecW'(w_row[row_q][j].im);
        end else begin
          basis_row_q[j] <= '0;
        end
      end
    end
  end

  assign basis_write_o = basis_write_q;
  assign basis_page_o  = page_next_q;
  assign basis_addr_o  = basis_addr_q;
  assign basis_data_o  = basis_row_q;

  // publication and page ownership
  assign publish_valid_o = state == SeqPublish;
  assign publish_done    = publish_valid_o && publish_ready_i;
  assign publish_o.page  = page_next_q;
  assign publish_o.rank  = jacobi_rank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_used_q <= '0;
      page_next_q <= 1'b0;
    end else begin
      for (int p = 0; p < Pages; p++) begin
        if (publish_done && (page_next_q == p[0])) begin
          page_used_q[p] <= 1'b1;
        end else if (page_release_i && (page_release_page_i == p[0])) begin
          page_used_q[p] <= 1'b0;
        end
      end
      if (publish_done) begin
        page_next_q <= !page_next_q;
      end
    end
  end

  assign status_valid_o        = publish_done;
  assign status_o.rank         = jacobi_rank;
  assign status_o.zero_columns = zero_count;
  assign status_o.exponent     = exp_report_q;
  assign ritz_o                = jacobi_ritz;
  assign start_release_o       = publish_done;
  assign start_release_page_o  = cfg_q.start_page;

  `CFI_ASSERT_KNOWN(SolverStoreFreeKnown, store_free_o)
  `CFI_ASSERT_KNOWN(SolverPublishValidKnown, publish_valid_o)
  `CFI_ASSERT_KNOWN(SolverBasisWriteKnown, basis_write_o)
  `CFI_ASSERT_KNOWN(SolverStartReadKnown, start_read_o)
  `CFI_ASSERT_HANDSHAKE(SolverPublish, publish_valid_o, publish_ready_i, publish_o)
  `CFI_ASSERT_HANDSHAKE(SolverStartRead, start_read_o, start_grant_i, start_addr_o)
  `CFI_ASSERT(SolverColumnWhileFree, col_write_i |-> store_free_o)
  `CFI_ASSERT(SolverColumnOrder, col_write_i |-> col_index_i == col_expect_q)
  `CFI_ASSERT(SolverLastColumn,
              last_write |-> col_index_i == FrameIdxW'(col_cfg_i.frames - FramesW'(1)))
  `CFI_ASSERT(SolverRowPageFree, basis_write_o |-> !page_used_q[basis_page_o])
  `CFI_ASSERT(SolverReleaseInUse, page_release_i |-> page_used_q[page_release_page_i])
  `CFI_ASSERT(SolverPublishKnown, publish_valid_o |-> !$isunknown(publish_o))
  `CFI_ASSERT(SolverStatusKnown, status_valid_o |-> !$isunknown({status_o, ritz_o}))
  `CFI_ASSERT(SolverRsqrtOnTime, (op_q[9].kind == OpNorm) |-> ##RsqrtLatency rsqrt_valid)
  `CFI_ASSERT(SolverJacobiIdle, jacobi_start |-> !jacobi_busy)
  `CFI_ASSERT(SolverScaleRight,
              (op_q[5].kind == OpScale) && !zeroed_q[op_q[5].col] |-> !shift_d.left)
  `CFI_ASSERT(SolverScaleOnTime, (op.kind == OpScale) |-> rsqrt_valid)
  `CFI_ASSERT(
      SolverCoefOnTime,
      (op.kind == OpSub) |-> tree_valid && (op_q[9].kind == OpDot) && (op_q[9].index == op.index) && (op_q[9].col == op.col))
  `CFI_ASSERT(
      SolverTreeOnTime,
      tree_valid == ((op_q[9].kind == OpDot) || (op_q[9].kind == OpNorm) || (op_q[9].kind == OpHDot)))
  `CFI_ASSERT(SolverTraceRange, first_q |-> trace_n_d[TraceW:TraceNW] == '0)
  `CFI_ASSERT(SolverZeroCount, jacobi_done |-> jacobi_zero_count == zero_count)

`ifndef SYNTHESIS
  // publication alternates the pages, counted apart from the page register
  int unsigned published;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published <= 0;
    end else if (publish_done) begin
      published <= published + 1;
    end
  end

  `CFI_ASSERT(SolverPageOrder, publish_done |-> publish_o.page == published[0])

  // published basis orthonormal within 2^-16 of the identity
  localparam longint OrthoBound = longint'(1) << (2 * BasisFrac - 16);
  localparam longint OrthoUnit = longint'(1) << (2 * BasisFrac);

  always_ff @(posedge clk_i) begin
    if (rst_ni && publish_done) begin
      for (int p = 0; p < VectorsMax; p++) begin
        for (int r = p; r < VectorsMax; r++) begin
          if ((p < int'(cfg_q.vectors) - int'(zero_count)) && (r < int'(cfg_q.vectors) - int'(zero_count))) begin
            longint gram_re;
            longint gram_im;
            gram_re = (p == r) ? -OrthoUnit : 0;
            gram_im = 0;
            for (int n = 0; n < int'(cfg_q.frames); n++) begin
              longint ar, ai, br, bi;
              ar = longint'(w_row[n][p].re);
              ai = longint'(w_row[n][p].im);
              br = longint'(w_row[n][r].re);
              bi = longint'(w_row[n][r].im);
              gram_re += ar * br + ai * bi;
              gram_im += ar * bi - ai * br;
            end
            SolverOrthonormal :
            assert ((gram_re <= OrthoBound) && (gram_re >= -OrthoBound) && (gram_im <= OrthoBound) &&
                    (gram_im >= -OrthoBound))
            else
              $error(
                  "published vectors %0d and %0d are not orthonormal: %0d %0d",
                  p,
                  r,
                  gram_re,
                  gram_im
              );
          end
        end
      end
    end
  end
`endif

endmodule
