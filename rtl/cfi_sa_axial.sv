`include "cfi_assert.svh"

module cfi_sa_axial
  import cfi_pkg::*;
  import cfi_sa_pkg::*;
#(
    parameter  int unsigned Credits = 8,
    localparam int unsigned CreditW = $clog2(Credits + 1)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          in_valid_i,
    input  cfi_acf_beat_t in_beat_i,
    output logic          in_take_o,
    output logic          ctx_push_o,
    input  logic          ctx_full_i,
    input  logic          credit_return_i,
    output logic          push_o,
    output cfi_sa_entry_t entry_o
);

  localparam int unsigned DelayDepth = 16;
  localparam int unsigned DelayIdxW = 4;

  typedef struct packed {
    logic push;
    logic token;
    logic close;
    logic first_gate;
    logic last_gate;
    logic [GateIdxW-1:0] gate;
    cfi_sa_line_t line;
    logic [AxialW-1:0] taps;
  } meta_t;

  function automatic logic [AxSumW-1:0] extend_unsigned(logic [AcfW-1:0] value);
    return AxSumW'(value);
  endfunction

  function automatic logic [AxSumW-1:0] extend_signed(logic [AcfW-1:0] value);
    return {{(AxSumW - AcfW) {value[AcfW-1]}}, value};
  endfunction

  // line and group state
  logic [CreditW-1:0] credit_q;
  logic flushing_q;
  logic [AxialW-1:0] flush_left_q;
  logic [StepW-1:0] step_q;
  logic [AxialW-1:0] taps_q;
  logic [AxialW-1:0] kernel_q;
  logic [GateW-1:0] gates_q;
  logic [BeamW-1:0] beams_q;
  logic [BeamIdxW-1:0] beam_q;
  logic last_slot_q;
  logic line_open_q;
  cfi_sa_line_t line_q;

  cfi_acf_t delay_q[DelayDepth];

  // issue
  cfi_ctx_t in_ctx;
  logic is_token;
  logic group_start;
  logic needs_ctx;
  logic credit_ok;
  logic take;
  logic data_step;
  logic flush_step;
  logic token_step;
  logic any_step;
  logic first;
  logic start;

  assign in_ctx = in_beat_i.ctx;
  assign is_token = in_beat_i.mark.token;
  assign group_start = !is_token && in_beat_i.mark.first_line && in_beat_i.mark.first_gate;
  assign needs_ctx = (is_token && in_ctx.last_slot) || group_start;
  assign credit_ok = (credit_q != '0);
  assign take = in_valid_i && !flushing_q && credit_ok && !(needs_ctx && ctx_full_i);
  assign data_step = take && !is_token;
  assign token_step = take && is_token;
  assign flush_step = flushing_q && credit_ok;
  assign any_step = data_step || flush_step;
  assign first = data_step && in_beat_i.mark.first_gate;
  assign start = data_step && group_start;

  // configuration of the step
  logic [AxialW-1:0] kernel;
  logic [AxialW-1:0] reach;
  logic [GateW-1:0] gates;
  logic [BeamW-1:0] beams;
  logic last_slot;

  assign kernel = start ? in_ctx.cfg.kernel_axial : kernel_q;
  assign reach = (kernel - AxialW'(1)) >> 1;
  assign gates = start ? in_ctx.cfg.gates : gates_q;
  assign beams = start ? in_ctx.cfg.beams : beams_q;
  assign last_slot = start ? in_ctx.last_slot : last_slot_q;

  // line attributes, fixed at the first gate of every line
  logic [BeamIdxW-1:0] beam;
  cfi_sa_line_t line;

  always_comb begin
    beam = beam_q;
    line = line_q;
    if (start) begin
      beam = '0;
      line.line = LineW'(in_ctx.slot) * LineW'(in_ctx.cfg.beams);
      line.lateral = in_ctx.cfg.kernel_lateral;
      line.gates = in_ctx.cfg.gates;
    end else if (first) begin
      beam = beam_q + 1'b1;
      line.line = line_q.line + 1'b1;
    end
    line.group_end = (BeamW'(beam) == beams - 1'b1);
    line.frame_end = line.group_end && last_slot;
  end

  // window position
  logic [StepW-1:0] step;
  logic enter_valid;
  logic leave_valid;
  logic [AxialW-1:0] taps;
  logic [DelayIdxW-1:0] leave_index;
  logic [StepW-1:0] out_step;
  logic out_valid;
  meta_t meta;

  assign step = first ? '0 : step_q + 1'b1;
  assign enter_valid = data_step;
  assign leave_valid = !first && (step >= StepW'(kernel));
  assign leave_index = DelayIdxW'(step - StepW'(kernel));
  assign out_step = step - StepW'(reach);
  assign out_valid = (step >= StepW'(reach));

  always_comb begin
    taps = taps_q;
    if (first) begin
      taps = AxialW'(1);
    end else begin
      if (enter_valid) begin
        taps = taps + 1'b1;
      end
      if (leave_valid) begin
        taps = taps - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(Credits);
      flushing_q <= 1'b0;
      flush_left_q <= '0;
      step_q <= '0;
      taps_q <= '0;
      kernel_q <= AxialW'(1);
      gates_q <= GateW'(GateMin);
      beams_q <= BeamW'(1);
      beam_q <= '0;
      last_slot_q <= 1'b0;
      line_open_q <= 1'b0;
      line_q <= '0;
    end else begin
      credit_q <= credit_q - CreditW'(meta.push) + CreditW'(credit_return_i);
      if (start) begin
        kernel_q <= in_ctx.cfg.kernel_axial;
        gates_q <= in_ctx.cfg.gates;
        beams_q <= in_ctx.cfg.beams;
        last_slot_q <= in_ctx.last_slot;
      end
      if (first) begin
        beam_q <= beam;
        line_q <= line;
      end
      if (any_step) begin
        step_q <= step;
        taps_q <= taps;
      end
      if (first) begin
        line_open_q <= 1'b1;
      end else if (any_step && meta.push && meta.last_gate) begin
        line_open_q <= 1'b0;
      end
      if (data_step && in_beat_i.mark.last_gate && (reach != '0)) begin
        flushing_q   <= 1'b1;
        flush_left_q <= reach;
      end else if (flush_step) begin
        flush_left_q <= flush_left_q - 1'b1;
        if (flush_left_q == AxialW'(1)) begin
          flushing_q <= 1'b0;
        end
      end
    end
  end

  // delay line, indexed by step modulo its depth
  always_ff @(posedge clk_i) begin
    if (data_step) begin
      delay_q[DelayIdxW'(step)] <= in_beat_i.acf;
    end
  end

  // entering and leaving taps
  logic step0_q;
  logic clear0_q;
  cfi_acf_t enter0_q;
  cfi_acf_t leave0_q;
  meta_t meta0_q;
  meta_t meta1_q;
  meta_t meta2_q;
  meta_t meta3_q;
  logic valid0_q;
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;

  always_comb begin
    meta = '0;
    meta.push = token_step || (any_step && out_valid);
    meta.token = token_step;
    meta.close = token_step && in_ctx.last_slot;
    meta.first_gate = (out_step == '0);
    meta.last_gate = (out_step == gates - 1'b1);
    meta.gate = GateIdxW'(out_step);
    meta.line = line;
    meta.taps = taps;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step0_q  <= 1'b0;
      clear0_q <= 1'b0;
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      step0_q  <= any_step;
      clear0_q <= first;
      valid0_q <= take || flush_step;
      valid1_q <= valid0_q;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_step) begin
      enter0_q <= data_step ? in_beat_i.acf : '0;
      leave0_q <= leave_valid ? delay_q[leave_index] : '0;
    end
    if (take || flush_step) begin
      meta0_q <= meta;
    end
    meta1_q <= meta0_q;
    meta2_q <= meta1_q;
    meta3_q <= meta2_q;
  end

  // running sums
  logic [AxSumW-1:0] sum_r0;
  logic [AxSumW-1:0] sum_r1_re;
  logic [AxSumW-1:0] sum_r1_im;

  cfi_sa_runsum u_runsum_r0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step0_q),
      .clear_i(clear0_q),
      .enter_i(extend_unsigned(enter0_q.r0)),
      .leave_i(extend_unsigned(leave0_q.r0)),
      .sum_o  (sum_r0)
  );

  cfi_sa_runsum u_runsum_r1_re (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step0_q),
      .clear_i(clear0_q),
      .enter_i(extend_signed(enter0_q.r1_re)),
      .leave_i(extend_signed(leave0_q.r1_re)),
      .sum_o  (sum_r1_re)
  );

  cfi_sa_runsum u_runsum_r1_im (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step0_q),
      .clear_i(clear0_q),
      .enter_i(extend_signed(enter0_q.r1_im)),
      .leave_i(extend_signed(leave0_q.r1_im)),
      .sum_o  (sum_r1_im)
  );

  // result towards the lateral stage
  assign in_take_o = take;
  assign ctx_push_o = take && needs_ctx;
  assign push_o = valid3_q && meta3_q.push;

  always_comb begin
    entry_o = '0;
    entry_o.token = meta3_q.token;
    entry_o.close = meta3_q.close;
    entry_o.first_gate = meta3_q.first_gate;
    entry_o.last_gate = meta3_q.last_gate;
    entry_o.gate = meta3_q.gate;
    entry_o.line = meta3_q.line;
    entry_o.axial.r0 = sum_r0;
    entry_o.axial.r1_re = sum_r1_re;
    entry_o.axial.r1_im = sum_r1_im;
    entry_o.axial.taps = meta3_q.taps;
  end

  `CFI_ASSERT(AxialTokenDropped, in_valid_i && is_token |-> in_ctx.dropped)
  `CFI_ASSERT(AxialGroupKept, in_valid_i && group_start |-> !in_ctx.dropped && !in_ctx.aborted)
  `CFI_ASSERT(AxialFirstSlot,
              in_valid_i && (is_token || group_start) && in_ctx.first_slot |-> in_ctx.slot == '0)
  `CFI_ASSERT(AxialCreditBound, credit_q <= CreditW'(Credits))
  `CFI_ASSERT(AxialCreditReturn, credit_return_i |-> credit_q < CreditW'(Credits))
  `CFI_ASSERT(AxialLastGate,
              data_step && !first |-> in_beat_i.mark.last_gate == (step == gates_q - 1'b1))
  `CFI_ASSERT(AxialFirstGate, data_step && group_start |-> in_beat_i.mark.first_gate)
  `CFI_ASSERT(AxialTokenBetweenLines, token_step |-> !line_open_q)
  `CFI_ASSERT(AxialLineStart, first |-> !line_open_q)
  `CFI_ASSERT(AxialLineGates, data_step && !first |-> line_open_q)
  `CFI_ASSERT(
      AxialTapsRange,
      valid0_q && meta0_q.push && !meta0_q.token |-> meta0_q.taps != '0 && meta0_q.taps <= kernel_q)

endmodule
