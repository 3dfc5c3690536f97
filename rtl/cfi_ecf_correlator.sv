`include "cfi_assert.svh"

module cfi_ecf_correlator
  import cfi_ecf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          s_valid_i,
    output logic                          s_ready_o,
    input  cfi_ecf_beat_t                 s_beat_i,
    output logic                          m_valid_o,
    input  logic                          m_ready_i,
    output cfi_ecf_beat_t                 m_beat_o,
    input  logic                          store_free_i,
    output logic                          col_write_o,
    output logic          [FrameIdxW-1:0] col_index_o,
    output cfi_ecf_corr_t [FramesMax-1:0] col_data_o,
    output logic                          col_last_o,
    output logic          [   TraceW-1:0] col_trace_o,
    output cfi_ecf_cfg_t                  col_cfg_o
);

  localparam int unsigned PowerW = 2 * SampleW + 1;

  // input and forward buffers
  logic in_valid;
  logic in_ready;
  cfi_ecf_beat_t in_beat;
  logic forward_ready;
  logic accept;

  cfi_skid #(
      .Width($bits(cfi_ecf_beat_t))
  ) u_in_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (s_beat_i),
      .m_valid_o(in_valid),
      .m_ready_i(in_ready),
      .m_data_o (in_beat)
  );

  cfi_skid #(
      .Width($bits(cfi_ecf_beat_t))
  ) u_out_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(accept),
      .s_ready_o(forward_ready),
      .s_data_i (in_beat),
      .m_valid_o(m_valid_o),
      .m_ready_i(m_ready_i),
      .m_data_o (m_beat_o)
  );

  // position in the block
  logic [FrameIdxW-1:0] frame_q;
  logic [PixelIdxW-1:0] pixel_q;
  logic last_pixel_q;
  logic frame_last;
  logic hold_for_store;

  assign frame_last = (frame_q == FrameIdxW'(in_beat.cfg.frames - 1'b1));

  // the block's last pixel starts only into a free correlation store
  assign hold_for_store = last_pixel_q && (frame_q == '0) && !store_free_i;
  assign in_ready = forward_ready && !hold_for_store;
  assign accept = in_valid && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
      pixel_q <= '0;
      last_pixel_q <= 1'b0;
    end else if (accept) begin
      frame_q <= frame_last ? '0 : frame_q + 1'b1;
      if (frame_last) begin
        pixel_q <= last_pixel_q ? '0 : pixel_q + 1'b1;
        last_pixel_q <= !last_pixel_q && ({1'b0, pixel_q} + PixelsW'(2) == in_beat.cfg.pixels);
      end
    end
  end

  // pipeline control, stage 1 operands, stage 2 products, stage 3 terms and reads
  localparam int unsigned Stages = 3;

  logic [Stages:1] valid_q;
  logic [FrameIdxW-1:0] index_q[1:Stages];
  logic [Stages:1] copy_q;
  logic [Stages:1] final_q;
  cfi_ecf_iq_t sample_q;
  cfi_ecf_cfg_t handover_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      copy_q  <= '0;
      final_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], accept};
      copy_q  <= {copy_q[Stages-1:1], accept && last_pixel_q};
      final_q <= {final_q[Stages-1:1], accept && last_pixel_q && frame_last};
    end
  end

  always_ff @(posedge clk_i) begin
    index_q[1] <= frame_q;
    for (int stage = 2; stage <= Stages; stage++) begin
      index_q[stage] <= index_q[stage-1];
    end
    if (accept) begin
      sample_q <= in_beat.iq;
    end
    if (accept && last_pixel_q && (frame_q == '0)) begin
      handover_cfg_q <= in_beat.cfg;
    end
  end

  // columns holding a partial sum, so the unreset accumulators read as zero until first written
  logic [FramesMax-1:0] column_live_q;
  logic read_zero;

  assign read_zero = !column_live_q[index_q[2]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_live_q <= '0;
    end else if (valid_q[Stages]) begin
      column_live_q[index_q[Stages]] <= !copy_q[Stages];
    end
  end

  // one lane per row of the upper triangle
  cfi_ecf_corr_t [FramesMax-1:0] lane_col;

  for (genvar row = 0; row < FramesMax; row++) begin : gen_lane
    cfi_ecf_corr_lane #(
        .Row(row)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (accept),
        .load_index_i (frame_q),
        .load_sample_i(in_beat.iq),
        .sample_i     (sample_q),
        .read_index_i (index_q[2]),
        .read_zero_i  (read_zero),
        .sum_valid_i  (valid_q[Stages]),
        .sum_index_i  (index_q[Stages]),
        .sum_copy_i   (copy_q[Stages]),
        .col_o        (lane_col[row])
    );
  end

  // sample power and the block trace
  logic signed [2*SampleW-1:0] power_i_q;
  logic signed [2*SampleW-1:0] power_q_q;
  logic [PowerW-1:0] power_q;
  logic [TraceW-1:0] trace_q;
  logic [TraceW-1:0] trace_sum;

  always_ff @(posedge clk_i) begin
    power_i_q <= sample_q.i * sample_q.i;
    power_q_q <= sample_q.q * sample_q.q;
    power_q   <= PowerW'(unsigned'(power_i_q)) + PowerW'(unsigned'(power_q_q));
  end

  assign trace_sum = trace_q + TraceW'(power_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q <= '0;
    end else if (valid_q[Stages]) begin
      trace_q <= final_q[Stages] ? '0 : trace_sum;
    end
  end

  // handover registers
  logic col_write_q;
  logic col_last_q;
  logic [FrameIdxW-1:0] col_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_write_q <= 1'b0;
      col_last_q  <= 1'b0;
    end else begin
      col_write_q <= valid_q[Stages] && copy_q[Stages];
      col_last_q  <= valid_q[Stages] && final_q[Stages];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Stages] && copy_q[Stages]) begin
      col_index_q <= index_q[Stages];
    end
    if (valid_q[Stages] && final_q[Stages]) begin
      col_trace_o <= trace_sum;
      col_cfg_o   <= handover_cfg_q;
    end
  end

  assign col_write_o = col_write_q;
  assign col_last_o  = col_last_q;
  assign col_index_o = col_index_q;
  assign col_data_o  = lane_col;

  // stream rules
  `CFI_ASSERT_HANDSHAKE(InputHold, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(ForwardHold, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT_KNOWN(ForwardValidKnown, m_valid_o)
  `CFI_ASSERT_KNOWN(ColWriteKnown, col_write_o)
  `CFI_ASSERT(ForwardKnown, m_valid_o |-> !$isunknown(m_beat_o))
  `CFI_ASSERT(ColumnKnown, col_write_o |-> !$isunknown({col_index_o, col_last_o, col_data_o}))
  `CFI_ASSERT(TraceKnown, col_last_o |-> !$isunknown({col_trace_o, col_cfg_o}))

  // markers against the position kept here
  `CFI_ASSERT(MarkPixelFirst, accept |-> (in_beat.mark.pixel_first == (frame_q == '0)))
  `CFI_ASSERT(MarkPixelLast, accept |-> (in_beat.mark.pixel_last == frame_last))
  `CFI_ASSERT(MarkBlockFirst,
              accept |-> (in_beat.mark.block_first == ((frame_q == '0) && (pixel_q == '0))))
  `CFI_ASSERT(MarkBlockLast, accept |-> (in_beat.mark.block_last == (frame_last && last_pixel_q)))
  `CFI_ASSERT(
      FramesLegal,
      accept |-> ((in_beat.cfg.frames >= FramesW'(FramesMin)) && (in_beat.cfg.frames <= FramesW'(FramesMax))))
  `CFI_ASSERT(
      PixelsLegal,
      accept |-> ((in_beat.cfg.pixels >= PixelsW'(PixelsMin)) && (in_beat.cfg.pixels <= PixelsW'(PixelsMax))))

  // handover order and the correlation store
  logic [FrameIdxW-1:0] expected_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_col_q <= '0;
    end else if (col_write_o) begin
      expected_col_q <= col_last_o ? '0 : expected_col_q + 1'b1;
    end
  end

  `CFI_ASSERT(ColumnOrder, col_write_o |-> (col_index_o == expected_col_q))
  `CFI_ASSERT(
      ColumnLast,
      col_write_o |-> (col_last_o == (col_index_o == FrameIdxW'(handover_cfg_q.frames - 1'b1))))
  `CFI_ASSERT(ColumnLastWrite, col_last_o |-> col_write_o)
  `CFI_ASSERT(ColumnStoreFree, col_write_o |-> store_free_i)
  `CFI_ASSERT(LastPixelStoreFree, (accept && last_pixel_q && (frame_q == '0)) |-> store_free_i)

`ifndef SYNTHESIS
  // configuration and forwarded count of each block
  cfi_ecf_cfg_t block_cfg_q;
  int unsigned forwarded_q;
  logic forward_take;

  assign forward_take = m_valid_o && m_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarded_q <= 0;
    end else if (forward_take) begin
      forwarded_q <= m_beat_o.mark.block_last ? 0 : forwarded_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      block_cfg_q <= in_beat.cfg;
    end
  end

  `CFI_ASSERT(BlockConfigStable,
              (accept && !in_beat.mark.block_first) |-> (in_beat.cfg == block_cfg_q))
  `CFI_ASSERT(
      ForwardCount,
      (forward_take && m_beat_o.mark.block_last) |-> (forwarded_q + 1 == 32'(m_beat_o.cfg.pixels) * 32'(m_beat_o.cfg.frames)))

  // hermitian and positive semidefinite at handover, checked against the diagonals already handed over
  typedef logic signed [2*CorrW+3:0] wide_t;

  wide_t diagonal_q[FramesMax];
  logic handover_psd;

  always_comb begin
    handover_psd = 1'b1;
    if (col_write_o) begin
      automatic int m = int'(col_index_o);
      automatic wide_t diag_m = wide_t'(col_data_o[m].re);
      if ((col_data_o[m].re < 0) || (col_data_o[m].im != '0)) begin
        handover_psd = 1'b0;
      end
      for (int n = 0; n < FramesMax; n++) begin
        if (n > m) begin
          if (col_data_o[n] != '0) handover_psd = 1'b0;
        end else if (n < m) begin
          automatic wide_t re = wide_t'(col_data_o[n].re);
          automatic wide_t im = wide_t'(col_data_o[n].im);
          if (re * re + im * im > diagonal_q[n] * diag_m) handover_psd = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_write_o) begin
      diagonal_q[col_index_o] <= wide_t'(col_data_o[col_index_o].re);
    end
  end

  `CFI_ASSERT(HandoverPsd, col_write_o |-> handover_psd)
`endif

  // covers
  `CFI_COVER(CoverStoreHold, in_valid && hold_for_store)
  `CFI_COVER(CoverForwardStall, m_valid_o && !m_ready_i)
  `CFI_COVER(CoverBackToBack, col_last_o && valid_q[1])

endmodule
