`include "cfi_assert.svh"

module cfi_spatial_avg
  import cfi_pkg::*;
  import cfi_sa_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          s_valid_i,
    output logic          s_ready_o,
    input  cfi_acf_beat_t s_beat_i,
    output logic          m_valid_o,
    input  logic          m_ready_i,
    output cfi_sum_beat_t m_beat_o
);

  localparam int unsigned AxialDepth = 8;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned CtxDepth = 4;

  // input buffer
  logic in_valid;
  logic in_take;
  cfi_acf_beat_t in_beat;

  cfi_skid #(
      .Width($bits(cfi_acf_beat_t))
  ) u_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (s_beat_i),
      .m_valid_o(in_valid),
      .m_ready_i(in_take),
      .m_data_o (in_beat)
  );

  // contexts of the groups and frame-closing tokens still to be emitted
  logic ctx_push;
  logic ctx_pop;
  logic ctx_empty;
  logic ctx_full;
  cfi_ctx_t ctx_head;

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
      // verilator lint_off PINCONNECTEMPTY
      // the fill level is not needed, the full flag gates new groups
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // axial sums
  logic axial_push;
  logic axial_pop;
  logic axial_empty;
  cfi_sa_entry_t axial_entry;
  cfi_sa_entry_t axial_head;

  cfi_sa_axial #(
      .Credits(AxialDepth)
  ) u_axial (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid),
      .in_beat_i      (in_beat),
      .in_take_o      (in_take),
      .ctx_push_o     (ctx_push),
      .ctx_full_i     (ctx_full),
      .credit_return_i(axial_pop),
      .push_o         (axial_push),
      .entry_o        (axial_entry)
  );

  cfi_fifo #(
      .Width($bits(cfi_sa_entry_t)),
      .Depth(AxialDepth)
  ) u_axial_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (axial_push),
      .push_data_i(axial_entry),
      .pop_i      (axial_pop),
      .pop_data_o (axial_head),
      .empty_o    (axial_empty),
      // verilator lint_off PINCONNECTEMPTY
      // credits keep the fifo from overflowing, so neither flag nor level is needed
      .full_o     (),
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // lateral sums over the line buffer
  logic out_push;
  logic out_pop;
  logic out_empty;
  cfi_sa_out_t out_entry;
  cfi_sa_out_t out_head;

  cfi_sa_lateral #(
      .Credits(OutDepth)
  ) u_lateral (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_valid_i   (!axial_empty),
      .head_i         (axial_head),
      .head_pop_o     (axial_pop),
      .credit_return_i(out_pop),
      .push_o         (out_push),
      .entry_o        (out_entry)
  );

  cfi_fifo #(
      .Width($bits(cfi_sa_out_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (out_push),
      .push_data_i(out_entry),
      .pop_i      (out_pop),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      // verilator lint_off PINCONNECTEMPTY
      // credits keep the fifo from overflowing, so neither flag nor level is needed
      .full_o     (),
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // output register, context joined from the context fifo
  logic out_load;
  logic m_valid_q;
  cfi_sum_beat_t m_beat_q;

  assign out_load = !out_empty && (!m_valid_q || m_ready_i);
  assign out_pop  = out_load;
  assign ctx_pop  = out_pop && out_head.pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (out_load) begin
      m_valid_q <= 1'b1;
    end else if (m_ready_i) begin
      m_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      m_beat_q <= '{out_head.mark, out_head.line, ctx_head, out_head.result};
    end
  end

  assign m_valid_o = m_valid_q;
  assign m_beat_o  = m_beat_q;

  // output line order
  logic out_take;
  logic line_open_q;
  logic line_seen_q;
  logic [LineW-1:0] last_line_q;

  assign out_take = m_valid_o && m_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open_q <= 1'b0;
      line_seen_q <= 1'b0;
      last_line_q <= '0;
    end else if (out_take) begin
      if (m_beat_o.mark.token) begin
        line_seen_q <= 1'b0;
      end else begin
        if (m_beat_o.mark.first_gate) begin
          line_open_q <= 1'b1;
          line_seen_q <= 1'b1;
          last_line_q <= m_beat_o.line;
        end
        if (m_beat_o.mark.last_gate) begin
          line_open_q <= 1'b0;
        end
      end
    end
  end

  function automatic logic [SumW-1:0] magnitude(logic [SumW-1:0] value);
    return value[SumW-1] ? SumW'(-value) : value;
  endfunction

  `CFI_ASSERT_KNOWN(InValidKnown, s_valid_i)
  `CFI_ASSERT_HANDSHAKE(InBeat, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_KNOWN(OutValidKnown, m_valid_o)
  `CFI_ASSERT_HANDSHAKE(OutBeat, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(OutContext, out_pop |-> !ctx_empty)
  `CFI_ASSERT(
      OutRealPart,
      m_valid_o && !m_beat_o.mark.token |-> m_beat_o.sum.r0 >= magnitude(m_beat_o.sum.r1_re))
  `CFI_ASSERT(
      OutImagPart,
      m_valid_o && !m_beat_o.mark.token |-> m_beat_o.sum.r0 >= magnitude(m_beat_o.sum.r1_im))
  `CFI_ASSERT(OutTaps,
              m_valid_o && !m_beat_o.mark.token |->
                  m_beat_o.sum.taps != '0 && m_beat_o.sum.taps <= TapW'(AxialMax * LateralMax))
  `CFI_ASSERT(OutLineOrder,
              out_take && m_beat_o.mark.first_gate && line_seen_q |-> m_beat_o.line > last_line_q)
  `CFI_ASSERT(OutLineStart,
              out_take && (m_beat_o.mark.first_gate || m_beat_o.mark.token) |-> !line_open_q)
  `CFI_ASSERT(OutLineGates,
              out_take && !m_beat_o.mark.first_gate && !m_beat_o.mark.token |-> line_open_q)
  `CFI_ASSERT(
      OutSameLine,
      out_take && !m_beat_o.mark.first_gate && !m_beat_o.mark.token |-> m_beat_o.line == last_line_q)

endmodule
