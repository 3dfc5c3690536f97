`include "cfi_assert.svh"

module cfi_autocorr
  import cfi_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           s_valid_i,
    output logic           s_ready_o,
    input  cfi_filt_beat_t s_beat_i,
    output logic           m_valid_o,
    input  logic           m_ready_i,
    output cfi_acf_beat_t  m_beat_o
);

  localparam int unsigned CtxDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned MultStages = 2;
  localparam int unsigned ChunkW = 4;
  localparam int unsigned SplitAt = FiltW;
  localparam int unsigned Chunks = (FiltW + ChunkW - 1) / ChunkW;
  localparam int unsigned LowW = SplitAt + $clog2(Chunks);
  localparam int unsigned HighW = 2 * FiltW - SplitAt + $clog2(Chunks);
  localparam int unsigned TermW = ((LowW > HighW) ? LowW : HighW) + 2;
  localparam int unsigned AccW = TermW + EnsIdxW;
  localparam int unsigned TermStage = MultStages + 1;
  localparam int unsigned AccStage = TermStage + 1;

  localparam int unsigned Products = 6;
  localparam int unsigned SquareI = 0;
  localparam int unsigned SquareQ = 1;
  localparam int unsigned LagII = 2;
  localparam int unsigned LagQQ = 3;
  localparam int unsigned LagQI = 4;
  localparam int unsigned LagIQ = 5;

  typedef struct packed {
    logic token;
    logic first;
    logic last;
    logic group_last;
    cfi_ens_mark_t mark;
  } stage_t;

  // input buffer
  logic in_valid;
  logic in_ready;
  logic in_accept;
  cfi_filt_beat_t in_beat;

  cfi_skid #(
      .Width($bits(cfi_filt_beat_t))
  ) u_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (s_beat_i),
      .m_valid_o(in_valid),
      .m_ready_i(in_ready),
      .m_data_o (in_beat)
  );

  logic in_token;
  logic in_group_first;
  logic in_result;
  cfi_ens_mark_t in_seen;
  cfi_ens_mark_t seen_q;
  logic out_credit;

  logic ctx_push;
  logic ctx_pop;
  logic ctx_full;
  logic ctx_empty;
  logic [$clog2(CtxDepth+1)-1:0] ctx_count;
  cfi_ctx_t ctx_head;

  assign in_token = in_beat.mark.token;
  assign in_group_first = !in_token && in_beat.mark.first_line && in_beat.mark.first_gate
                          && in_beat.mark.first_sample;
  assign in_result = in_token || in_beat.mark.last_sample;

  // line and gate markers of the ensemble so far
  always_comb begin
    in_seen = in_beat.mark.first_sample ? '0 : seen_q;
    in_seen.token = in_token;
    in_seen.first_line |= in_beat.mark.first_line;
    in_seen.last_line |= in_beat.mark.last_line;
    in_seen.first_gate |= in_beat.mark.first_gate;
    in_seen.last_gate |= in_beat.mark.last_gate;
  end

  assign in_ready = in_valid && !(in_result && !out_credit)
                    && !(ctx_full && (in_token || in_group_first));
  assign in_accept = in_valid && in_ready;
  assign ctx_push = in_accept && (in_token || in_group_first);

  cfi_fifo #(
      .Width($bits(cfi_ctx_t)),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ctx_push),
      .push_data_i(in_beat.ctx),
      .pop_i      (ctx_pop),
      .pop_data_o (ctx_head),
      .empty_o    (ctx_empty),
      .full_o     (ctx_full),
      .count_o    (ctx_count)
  );

  // one operand pair per product, so every multiplier has its own input flops
  logic [AccStage:0] valid_q;
  stage_t stage_q[AccStage+1];
  cfi_filt_t y_last_q;
  logic signed [FiltW-1:0] operand_a_q[Products];
  logic signed [FiltW-1:0] operand_b_q[Products];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      seen_q  <= '0;
    end else begin
      valid_q <= {valid_q[AccStage-1:0], in_accept};
      if (in_accept && !in_token) begin
        seen_q <= in_seen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0].token <= in_token;
    stage_q[0].first <= in_beat.mark.first_sample;
    stage_q[0].last <= in_beat.mark.last_sample;
    stage_q[0].group_last <= !in_token && in_beat.mark.last_sample && in_seen.last_line && in_seen.last_gate;
    stage_q[0].mark <= in_token ? '{token: 1'b1, default: 1'b0} : in_seen;
    for (int stage = 1; stage <= AccStage; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
    if (in_accept && !in_token) begin
      y_last_q <= in_beat.y;
    end
    operand_a_q[SquareI] <= in_beat.y.i;
    operand_b_q[SquareI] <= in_beat.y.i;
    operand_a_q[SquareQ] <= in_beat.y.q;
    operand_b_q[SquareQ] <= in_beat.y.q;
    operand_a_q[LagII]   <= in_beat.y.i;
    operand_b_q[LagII]   <= y_last_q.i;
    operand_a_q[LagQQ]   <= in_beat.y.q;
    operand_b_q[LagQQ]   <= y_last_q.q;
    operand_a_q[LagQI]   <= in_beat.y.q;
    operand_b_q[LagQI]   <= y_last_q.i;
    operand_a_q[LagIQ]   <= in_beat.y.i;
    operand_b_q[LagIQ]   <= y_last_q.q;
  end

  // six products, each as high * 2^SplitAt + low
  logic [LowW-1:0] low[Products];
  logic signed [HighW-1:0] high[Products];

  for (genvar product = 0; product < Products; product++) begin : gen_product
    cfi_wf_mult #(
        .WidthA (FiltW),
        .WidthB (FiltW),
        .ChunkW (ChunkW),
        .SplitAt(SplitAt)
    ) u_mult (
        .clk_i (clk_i),
        .a_i   (operand_a_q[product]),
        .b_i   (operand_b_q[product]),
        .low_o (low[product]),
        .high_o(high[product])
    );
  end

  // per-sample terms, lag one starts at the second sample
  logic signed [TermW-1:0] power_low_q;
  logic signed [TermW-1:0] power_high_q;
  logic signed [TermW-1:0] real_low_q;
  logic signed [TermW-1:0] real_high_q;
  logic signed [TermW-1:0] imag_low_q;
  logic signed [TermW-1:0] imag_high_q;

  always_ff @(posedge clk_i) begin
    power_low_q  <= TermW'(low[SquareI]) + TermW'(low[SquareQ]);
    power_high_q <= TermW'(high[SquareI]) + TermW'(high[SquareQ]);
    if (stage_q[MultStages].first) begin
      real_low_q  <= '0;
      real_high_q <= '0;
      imag_low_q  <= '0;
      imag_high_q <= '0;
    end else begin
      real_low_q  <= TermW'(low[LagII]) + TermW'(low[LagQQ]);
      real_high_q <= TermW'(high[LagII]) + TermW'(high[LagQQ]);
      imag_low_q  <= TermW'(low[LagQI]) - TermW'(low[LagIQ]);
      imag_high_q <= TermW'(high[LagQI]) - TermW'(high[LagIQ]);
    end
  end

  // ensemble sums, both halves
  logic signed [AccW-1:0] power_low_acc_q;
  logic signed [AccW-1:0] power_high_acc_q;
  logic signed [AccW-1:0] real_low_acc_q;
  logic signed [AccW-1:0] real_high_acc_q;
  logic signed [AccW-1:0] imag_low_acc_q;
  logic signed [AccW-1:0] imag_high_acc_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[TermStage] && !stage_q[TermStage].token) begin
      if (stage_q[TermStage].first) begin
        power_low_acc_q  <= AccW'(power_low_q);
        power_high_acc_q <= AccW'(power_high_q);
        real_low_acc_q   <= AccW'(real_low_q);
        real_high_acc_q  <= AccW'(real_high_q);
        imag_low_acc_q   <= AccW'(imag_low_q);
        imag_high_acc_q  <= AccW'(imag_high_q);
      end else begin
        power_low_acc_q  <= power_low_acc_q + AccW'(power_low_q);
        power_high_acc_q <= power_high_acc_q + AccW'(power_high_q);
        real_low_acc_q   <= real_low_acc_q + AccW'(real_low_q);
        real_high_acc_q  <= real_high_acc_q + AccW'(real_high_q);
        imag_low_acc_q   <= imag_low_acc_q + AccW'(imag_low_q);
        imag_high_acc_q  <= imag_high_acc_q + AccW'(imag_high_q);
      end
    end
  end

  // the carries of the low half join the high half once per ensemble
  function automatic logic [AcfW-1:0] join_halves(logic signed [AccW-1:0] high_half,
                                                  logic signed [AccW-1:0] low_half);
    logic [AcfW-SplitAt-1:0] upper;
    upper = (AcfW - SplitAt)'(high_half + (low_half >>> SplitAt));
    return {upper[AcfW-SplitAt-1:0], low_half[SplitAt-1:0]};
  endfunction

  // output queue, one entry for every ensemble or token in flight
  cfi_acf_t out_acf;
  logic [$bits(cfi_acf_beat_t)-1:0] out_beat;

  assign out_acf.r0 = join_halves(power_high_acc_q, power_low_acc_q);
  assign out_acf.r1_re = join_halves(real_high_acc_q, real_low_acc_q);
  assign out_acf.r1_im = join_halves(imag_high_acc_q, imag_low_acc_q);

  cfi_out_stage #(
      .MarkW($bits(cfi_ens_mark_t)),
      .DataW($bits(cfi_acf_t)),
      .Depth(OutDepth)
  ) u_out_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reserve_i     (in_accept && in_result),
      .credit_o      (out_credit),
      .push_i        (valid_q[AccStage] && (stage_q[AccStage].token || stage_q[AccStage].last)),
      .push_mark_i   (stage_q[AccStage].mark),
      .push_release_i(stage_q[AccStage].token || stage_q[AccStage].group_last),
      .push_data_i   (stage_q[AccStage].token ? '0 : out_acf),
      .ctx_valid_i   (!ctx_empty),
      .ctx_i         (ctx_head),
      .ctx_pop_o     (ctx_pop),
      .m_valid_o     (m_valid_o),
      .m_ready_i     (m_ready_i),
      .m_beat_o      (out_beat)
  );

  assign m_beat_o = cfi_acf_beat_t'(out_beat);

  // handshakes and queues
  `CFI_ASSERT_KNOWN(AcfOutValidKnown, m_valid_o)
  `CFI_ASSERT_HANDSHAKE(AcfIn, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(AcfOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(AcfOutKnown, m_valid_o |-> !$isunknown(m_beat_o.mark))
  `CFI_ASSERT(AcfCtxBound, ctx_count <= $bits(ctx_count)'(CtxDepth))

  // cases worth reaching
  `CFI_COVER(AcfCreditWait, in_valid && in_result && !out_credit)
  `CFI_COVER(AcfTokenOut, m_valid_o && m_ready_i && m_beat_o.mark.token)
  `CFI_COVER(AcfZeroPower, m_valid_o && !m_beat_o.mark.token && m_beat_o.acf.r0 == '0)

  // lag zero dominates lag one
  `CFI_ASSERT(
      AcfPowerReal,
      m_valid_o && !m_beat_o.mark.token |-> m_beat_o.acf.r0 >= AcfW'(m_beat_o.acf.r1_re < 0 ? -m_beat_o.acf.r1_re : m_beat_o.acf.r1_re))
  `CFI_ASSERT(
      AcfPowerImag,
      m_valid_o && !m_beat_o.mark.token |-> m_beat_o.acf.r0 >= AcfW'(m_beat_o.acf.r1_im < 0 ? -m_beat_o.acf.r1_im : m_beat_o.acf.r1_im))

`ifndef SYNTHESIS
  localparam int unsigned SquareW = 2 * AcfW + 2;

  logic signed [SquareW-1:0] power_wide;
  logic signed [SquareW-1:0] real_wide;
  logic signed [SquareW-1:0] imag_wide;
  logic signed [SquareW-1:0] power_square;
  logic signed [SquareW-1:0] lag_square;

  always_comb begin
    power_wide = SquareW'(m_beat_o.acf.r0);
    real_wide = SquareW'(m_beat_o.acf.r1_re);
    imag_wide = SquareW'(m_beat_o.acf.r1_im);
    power_square = power_wide * power_wide;
    lag_square = real_wide * real_wide + imag_wide * imag_wide;
  end

  `CFI_ASSERT(AcfPowerMagnitude, m_valid_o && !m_beat_o.mark.token |-> power_square >= lag_square)
`endif

endmodule
