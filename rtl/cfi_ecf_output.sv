`include "cfi_assert.svh"

module cfi_ecf_output
  import cfi_ecf_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               s_valid_i,
    output logic                               s_ready_o,
    input  cfi_ecf_filt_beat_t                 s_beat_i,
    output logic                               m_axis_tvalid_o,
    input  logic                               m_axis_tready_i,
    output logic               [         31:0] m_axis_tdata_o,
    output logic               [TuserOutW-1:0] m_axis_tuser_o,
    output logic                               m_axis_tlast_o,
    output logic                               block_done_o,
    output logic                               saturated_o
);

  localparam int unsigned GainMax = (1 << GainW) - 1;
  localparam int unsigned ScaledW = FiltW + GainMax;
  localparam int unsigned RoundShift = FiltFrac;
  localparam int unsigned RoundedW = ScaledW - RoundShift;
  localparam logic signed [ScaledW-1:0] RoundHalf = ScaledW'(1) <<< (RoundShift - 1);
  localparam logic signed [RoundedW-1:0] SampleMax = (RoundedW'(1) <<< (SampleW - 1)) - 1;
  localparam logic signed [RoundedW-1:0] SampleMin = -(RoundedW'(1) <<< (SampleW - 1));

  typedef struct packed {
    logic [RankW-1:0] rank;
    cfi_ecf_mark_t mark;
    logic signed [ScaledW-1:0] q;
    logic signed [ScaledW-1:0] i;
  } scaled_t;

  // gain and rounding half ahead of the input buffer, y * 2^g + 2^11 is exact in 47 bits
  scaled_t in_scaled;

  assign in_scaled.rank = s_beat_i.rank;
  assign in_scaled.mark = s_beat_i.mark;
  assign in_scaled.i = (ScaledW'(s_beat_i.y.i) <<< s_beat_i.gain) + RoundHalf;
  assign in_scaled.q = (ScaledW'(s_beat_i.y.q) <<< s_beat_i.gain) + RoundHalf;

  logic beat_valid;
  logic beat_ready;
  scaled_t beat;

  cfi_skid #(
      .Width($bits(scaled_t))
  ) u_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (in_scaled),
      .m_valid_o(beat_valid),
      .m_ready_i(beat_ready),
      .m_data_o (beat)
  );

  // floor division by 2^12 and saturation
  function automatic logic [SampleW-1:0] saturate(logic signed [ScaledW-1:0] scaled);
    logic signed [RoundedW-1:0] rounded;
    rounded = RoundedW'(scaled >>> RoundShift);
    if (rounded > SampleMax) begin
      return SampleMax[SampleW-1:0];
    end
    if (rounded < SampleMin) begin
      return SampleMin[SampleW-1:0];
    end
    return rounded[SampleW-1:0];
  endfunction

  function automatic logic clipped(logic signed [ScaledW-1:0] scaled);
    logic signed [RoundedW-1:0] rounded;
    rounded = RoundedW'(scaled >>> RoundShift);
    return (rounded > SampleMax) || (rounded < SampleMin);
  endfunction

  logic [SampleW-1:0] out_i;
  logic [SampleW-1:0] out_q;
  logic out_saturated;

  assign out_i = saturate(beat.i);
  assign out_q = saturate(beat.q);
  assign out_saturated = clipped(beat.i) || clipped(beat.q);

  // output register
  logic load;
  logic valid_q;
  logic [31:0] data_q;
  logic [TuserOutW-1:0] user_q;
  logic last_q;
  logic clipped_q;
  logic saturated_q;
  logic block_done_q;

  assign beat_ready = !valid_q || m_axis_tready_i;
  assign load = beat_valid && beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
      user_q  <= '0;
      last_q  <= 1'b0;
      clipped_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
      data_q <= {out_q, out_i};
      user_q[TuserPixelBit] <= beat.mark.pixel_first;
      user_q[TuserFirstBit] <= beat.mark.block_first;
      user_q[TuserRankLsb+:RankW] <= beat.rank;
      last_q <= beat.mark.block_last;
      clipped_q <= out_saturated;
    end else if (m_axis_tready_i) begin
      valid_q <= 1'b0;
    end
  end

  // a saturated sample is counted as it leaves, and the block with its last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_q  <= 1'b0;
      block_done_q <= 1'b0;
    end else begin
      saturated_q  <= valid_q && m_axis_tready_i && clipped_q;
      block_done_q <= valid_q && m_axis_tready_i && last_q;
    end
  end

  assign m_axis_tvalid_o = valid_q;
  assign m_axis_tdata_o = data_q;
  assign m_axis_tuser_o = user_q;
  assign m_axis_tlast_o = last_q;
  assign saturated_o = saturated_q;
  assign block_done_o = block_done_q;

  logic unused_mark;
  assign unused_mark = beat.mark.pixel_last;

  // stream rules
  `CFI_ASSERT_KNOWN(OutputValidKnown, m_axis_tvalid_o)
  `CFI_ASSERT_HANDSHAKE(OutputIn, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(OutputAxis, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})
  `CFI_ASSERT(OutputAxisKnown, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tuser_o,
                                                                m_axis_tlast_o}))
  `CFI_ASSERT(OutputGainKnown, s_valid_i |-> !$isunknown(s_beat_i.gain))

  // one TLAST a block, between its first beat and the next block's
  logic taken;
  logic block_open_q;

  assign taken = m_axis_tvalid_o && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= 1'b0;
    end else if (taken && m_axis_tlast_o) begin
      block_open_q <= 1'b0;
    end else if (taken && m_axis_tuser_o[TuserFirstBit]) begin
      block_open_q <= 1'b1;
    end
  end

  `CFI_ASSERT(OutputBlockFirstOnce, taken && m_axis_tuser_o[TuserFirstBit] |-> !block_open_q)
  `CFI_ASSERT(OutputLastOnce,
              taken && m_axis_tlast_o |-> block_open_q || m_axis_tuser_o[TuserFirstBit])
  `CFI_ASSERT(OutputBlockStartsPixel,
              taken && m_axis_tuser_o[TuserFirstBit] |-> m_axis_tuser_o[TuserPixelBit])
  `CFI_ASSERT(OutputInsideBlock, taken && !m_axis_tuser_o[TuserFirstBit] |-> block_open_q)
  `CFI_ASSERT(OutputDoneAfterLast, block_done_o |-> $past(taken && m_axis_tlast_o))

  `CFI_COVER(OutputBackpressure, m_axis_tvalid_o && !m_axis_tready_i)
  `CFI_COVER(OutputSaturated, saturated_o)
  `CFI_COVER(OutputSaturatedHeld, clipped_q && m_axis_tvalid_o && !m_axis_tready_i)
  `CFI_ASSERT(OutputSaturatedAfterTaken, saturated_o |-> $past(taken))

endmodule
