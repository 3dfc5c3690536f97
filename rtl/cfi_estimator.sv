`include "cfi_assert.svh"

module cfi_estimator
  import cfi_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          s_valid_i,
    output logic          s_ready_o,
    input  cfi_sum_beat_t s_beat_i,
    output logic          m_valid_o,
    input  logic          m_ready_i,
    output cfi_est_beat_t m_beat_o
);

  localparam int unsigned Stages = 21;
  localparam int unsigned OutDepth = 24;
  localparam int unsigned CtxDepth = 5;
  localparam int unsigned UsedW = $clog2(OutDepth + 1);
  localparam int unsigned CtxCountW = $clog2(CtxDepth + 1);
  localparam int unsigned ShiftW = $clog2(SumW);

  typedef struct packed {
    cfi_line_mark_t   mark;
    logic [LineW-1:0] line;
  } side_t;

  typedef struct packed {
    side_t side;
    cfi_est_t est;
  } out_t;

  // credits, context fifo room and ready
  logic accept;
  logic pop;
  logic ready_q;
  logic [UsedW-1:0] used_q;
  logic [UsedW-1:0] used_d;
  logic [Stages:1] valid_q;
  logic [EnsW-1:0] ensemble_q;
  logic line_start;
  logic ctx_push;
  logic ctx_pop;
  logic ctx_empty;
  logic ctx_full;
  logic [CtxCountW-1:0] ctx_count;
  logic [CtxCountW-1:0] ctx_count_d;
  out_t out_head;
  cfi_ctx_t ctx_head;

  assign accept = s_valid_i && ready_q;
  assign pop = m_valid_o && m_ready_i;
  assign used_d = used_q + UsedW'(accept) - UsedW'(pop);
  assign line_start = s_beat_i.mark.first_gate && !s_beat_i.mark.token;
  assign ctx_push = accept && (s_beat_i.mark.token || s_beat_i.mark.first_gate);
  assign ctx_pop = pop && (out_head.side.mark.token || out_head.side.mark.last_gate) && !ctx_empty;
  assign ctx_count_d = ctx_count + CtxCountW'(ctx_push) - CtxCountW'(ctx_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      ready_q <= 1'b0;
      valid_q <= '0;
      ensemble_q <= CfgReset.ensemble;
    end else begin
      used_q  <= used_d;
      ready_q <= (used_d < UsedW'(OutDepth)) && (ctx_count_d < CtxCountW'(CtxDepth));
      valid_q <= {valid_q[Stages-1:1], accept};
      if (accept && line_start) begin
        ensemble_q <= s_beat_i.ctx.cfg.ensemble;
      end
    end
  end

  assign s_ready_o = ready_q;

  // stage 1, input register
  cfi_sum_t s1_sum_q;
  side_t s1_side_q;
  logic [EnsW-1:0] s1_ensemble_q;

  always_ff @(posedge clk_i) begin
    s1_sum_q <= s_beat_i.sum;
    s1_side_q <= '{mark: s_beat_i.mark, line: s_beat_i.line};
    s1_ensemble_q <= line_start ? s_beat_i.ctx.cfg.ensemble : ensemble_q;
  end

  // phase and ratio
  logic [cfi_est_tables_pkg::MantW-1:0] s6_r1_mant;
  logic [ShiftW-1:0] s5_r1_shift;
  logic s5_r1_zero;
  logic [cfi_est_tables_pkg::SqrtBaseW-1:0] s14_root;
  logic signed [PhaseW-1:0] s16_phase;

  cfi_est_phase #(
      .Stages(Stages)
  ) u_phase (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q),
      .re_i   (s1_sum_q.r1_re),
      .im_i   (s1_sum_q.r1_im),
      .mant_o (s6_r1_mant),
      .shift_o(s5_r1_shift),
      .zero_o (s5_r1_zero),
      .root_o (s14_root),
      .phase_o(s16_phase)
  );

  // log power
  logic [cfi_est_tables_pkg::MantW-1:0] s4_r0_mant;
  logic [ShiftW-1:0] s4_r0_shift;
  logic s4_r0_zero;
  logic [PowerW-1:0] s9_power;

  cfi_est_power #(
      .Stages(Stages)
  ) u_power (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q),
      .r0_i      (s1_sum_q.r0),
      .ensemble_i(s1_ensemble_q),
      .taps_i    (s1_sum_q.taps),
      .mant_o    (s4_r0_mant),
      .shift_o   (s4_r0_shift),
      .zero_o    (s4_r0_zero),
      .power_o   (s9_power)
  );

  // variance
  logic [VarW-1:0] s21_variance;

  cfi_est_variance #(
      .Stages(Stages)
  ) u_variance (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q),
      .mant_i    (s6_r1_mant),
      .shift_i   (s5_r1_shift),
      .zero_i    (s5_r1_zero),
      .root_i    (s14_root),
      .r0_mant_i (s4_r0_mant),
      .r0_shift_i(s4_r0_shift),
      .r0_zero_i (s4_r0_zero),
      .variance_o(s21_variance)
  );

  // alignment to the last stage
  side_t s21_side;
  logic signed [PhaseW-1:0] s21_phase;
  logic [PowerW-1:0] s21_power;
  out_t out_push;

  cfi_est_delay #(
      .Width($bits(side_t)),
      .Depth(Stages - 1)
  ) u_side_delay (
      .clk_i (clk_i),
      .data_i(s1_side_q),
      .data_o(s21_side)
  );

  cfi_est_delay #(
      .Width(PhaseW),
      .Depth(Stages - 16)
  ) u_phase_delay (
      .clk_i (clk_i),
      .data_i(s16_phase),
      .data_o(s21_phase)
  );

  cfi_est_delay #(
      .Width(PowerW),
      .Depth(Stages - 9)
  ) u_power_delay (
      .clk_i (clk_i),
      .data_i(s9_power),
      .data_o(s21_power)
  );

  // a token carries no estimate
  always_comb begin
    out_push.side = s21_side;
    out_push.est  = '{phase: s21_phase, power: s21_power, variance: s21_variance};
    if (s21_side.mark.token) begin
      out_push.est = '0;
    end
  end

  // output and context fifos
  logic out_empty;
  logic out_full;
  logic [UsedW-1:0] out_count;

  cfi_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (valid_q[Stages]),
      .push_data_i(out_push),
      .pop_i      (pop),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      .full_o     (out_full),
      .count_o    (out_count)
  );

  cfi_fifo #(
      .Width($bits(cfi_ctx_t)),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ctx_push),
      .push_data_i(s_beat_i.ctx),
      .pop_i      (ctx_pop),
      .pop_data_o (ctx_head),
      .empty_o    (ctx_empty),
      .full_o     (ctx_full),
      .count_o    (ctx_count)
  );

  assign m_valid_o = !out_empty;
  assign m_beat_o = '{
          mark: out_head.side.mark,
          line: out_head.side.line,
          ctx: ctx_head,
          est: out_head.est
      };

  function automatic logic [SumW-1:0] magnitude(logic signed [SumW-1:0] value);
    return value[SumW-1] ? SumW'(-value) : SumW'(value);
  endfunction

  `CFI_ASSERT_HANDSHAKE(EstIn, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(EstOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT_KNOWN(EstReadyKnown, s_ready_o)
  `CFI_ASSERT_KNOWN(EstValidKnown, m_valid_o)
  `CFI_ASSERT_KNOWN(EstOutKnown, m_valid_o ? out_head : '0)
  `CFI_ASSERT(EstCredits, used_q <= UsedW'(OutDepth) && used_q >= out_count)
  `CFI_ASSERT(EstOutRoom, valid_q[Stages] |-> !out_full)
  `CFI_ASSERT(EstCtxRoom, ctx_push |-> !ctx_full)
  `CFI_ASSERT(EstCtxPresent,
              pop && (out_head.side.mark.token || out_head.side.mark.last_gate) |-> !ctx_empty)
  `CFI_ASSERT(EstR0Bound, valid_q[1] && !s1_side_q.mark.token |-> s1_sum_q.r0 >= magnitude(
                          s1_sum_q.r1_re) && s1_sum_q.r0 >= magnitude(s1_sum_q.r1_im))
  `CFI_ASSERT(EstTokenQuiet, m_valid_o && m_beat_o.mark.token |-> m_beat_o.est == '0)
  `CFI_ASSERT(
      EstZeroPower,
      m_valid_o && !m_beat_o.mark.token && m_beat_o.est.power == '0 |-> m_beat_o.est.variance == '0)
  `CFI_COVER(EstInputStall, s_valid_i && !s_ready_o)
  `CFI_COVER(EstOutputStall, m_valid_o && !m_ready_i)
  `CFI_COVER(EstCtxStall, !ready_q && used_q < UsedW'(OutDepth))
  `CFI_COVER(EstNegativeAxis, pop && m_beat_o.est.phase == PhaseW'(-2048))

endmodule
