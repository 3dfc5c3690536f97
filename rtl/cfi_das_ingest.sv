`include "cfi_assert.svh"

module cfi_das_ingest
  import cfi_das_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // channel data
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [       127:0] s_axis_tdata_i,
    input  logic [TuserInW-1:0] s_axis_tuser_i,

    // control
    input  logic         enable_i,
    input  cfi_das_cfg_t active_cfg_i,
    input  cfi_das_cfg_t pending_cfg_i,
    input  logic         commit_pending_i,
    output logic         commit_apply_o,
    output logic         firing_open_o,
    output logic         firing_start_o,
    output logic         firing_start_page_o,
    output logic         firing_complete_o,
    output logic         firing_drop_o,
    output logic         firing_drop_page_o,
    output logic         firing_cut_o,
    output logic         firing_cut_page_o,
    output logic         stray_beat_o,

    // delayed writes to the lanes
    output cfi_das_write_t write_o,

    // firing descriptors and the half handover
    output logic          desc_valid_o,
    input  logic          desc_ready_i,
    output cfi_das_desc_t desc_o,
    output logic          fill_release_o,
    output logic          fill_drop_o,
    input  logic          read_release_i
);

  localparam int unsigned BeatGroupW = QuadIdxW + 1;
  localparam int unsigned Halves = 2;
  localparam int unsigned LineEndW = LineAddrW + 1;

  typedef enum logic [1:0] {
    StateIdle = 2'd0,
    StateWrite = 2'd1,
    StateDiscard = 2'd2
  } state_e;

  // framing state
  state_e state_q;
  state_e state_d;
  logic page_q;
  logic [BeatGroupW-1:0] group_q;
  logic [BeatGroupW-1:0] group_last_q;
  logic [SampleIdxW-1:0] sample_q;
  logic [SampleIdxW-1:0] sample_last_q;
  logic tready_q;
  logic tready_d;

  // half ownership, writer side
  logic [Halves-1:0] readable_q;
  logic [Halves-1:0] readable_d;
  logic write_half_q;
  logic write_half_d;
  logic read_half_q;

  // beat decode
  logic accept;
  logic start_bit;
  logic start;
  cfi_das_cfg_t start_cfg;
  logic [LineAddrW-1:0] first_line;
  logic line_bad;
  logic open_start;
  logic in_firing;
  logic in_write;
  logic at_end;
  logic complete;
  logic discard_end;
  logic cut;
  logic enable_drop;
  logic drop_open;
  logic stray;
  logic write_now;

  // position of the beat being taken
  logic [BeatGroupW-1:0] pos_group;
  logic [SampleIdxW-1:0] pos_sample;
  logic [BeatGroupW-1:0] lim_group;
  logic [SampleIdxW-1:0] lim_sample;
  logic group_end;

  // write delay line
  cfi_das_write_t write_beat;
  logic [IngestWriteDelay-1:0] write_valid_q;
  cfi_das_write_t write_pipe_q[IngestWriteDelay];

  // descriptor
  logic [ChannelsMax-1:0] channel_below;

  assign s_axis_tready_o = tready_q;
  assign accept = s_axis_tvalid_i && tready_q;
  assign start_bit = s_axis_tuser_i[TuserFiringBit];
  assign first_line = s_axis_tuser_i[TuserLineLsb+:LineAddrW];

  // a firing start takes the pending set when a commit waits
  assign start_cfg = commit_pending_i ? pending_cfg_i : active_cfg_i;
  assign line_bad = (LineEndW'(first_line) + LineEndW'(start_cfg.lines)) > LineEndW'(LineEntries);

  assign start = accept && enable_i && start_bit;
  assign open_start = start && !line_bad;
  assign in_firing = accept && enable_i && !start_bit && (state_q != StateIdle);
  assign in_write = in_firing && (state_q == StateWrite);

  assign pos_group = start ? '0 : group_q;
  assign pos_sample = start ? '0 : sample_q;
  assign lim_group = start ? BeatGroupW'((start_cfg.channels >> 2) - 1'b1) : group_last_q;
  assign lim_sample = start ? SampleIdxW'(start_cfg.samples - 1'b1) : sample_last_q;
  assign group_end = (pos_group == lim_group);
  assign at_end = group_end && (pos_sample == lim_sample);

  assign complete = in_write && at_end;
  assign discard_end = in_firing && (state_q == StateDiscard) && at_end;
  assign cut = start && (state_q == StateWrite);
  assign enable_drop = !enable_i && (state_q == StateWrite);
  assign drop_open = cut || enable_drop;
  assign stray = accept && !start && !in_firing;
  assign write_now = open_start || in_write;

  // framing state
  always_comb begin
    state_d = state_q;
    if (start) begin
      state_d = line_bad ? StateDiscard : StateWrite;
    end else if (!enable_i || complete || discard_end) begin
      state_d = StateIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      page_q <= 1'b0;
      group_last_q <= '0;
      sample_last_q <= '0;
      group_q <= '0;
      sample_q <= '0;
    end else begin
      state_q <= state_d;
      if (start) begin
        page_q <= start_cfg.page;
        group_last_q <= lim_group;
        sample_last_q <= lim_sample;
      end
      if (start || in_firing) begin
        group_q  <= group_end ? '0 : pos_group + 1'b1;
        sample_q <= group_end ? pos_sample + 1'b1 : pos_sample;
      end
    end
  end

  // halves: the writer fills write_half_q, the reader releases in fill order
  assign write_half_d = write_half_q ^ complete;

  always_comb begin
    readable_d = readable_q;
    if (complete) begin
      readable_d[write_half_q] = 1'b1;
    end
    if (read_release_i) begin
      readable_d[read_half_q] = 1'b0;
    end
  end

  // ready for the next cycle, from the state after this edge
  assign tready_d = (state_d != StateIdle) || !readable_d[write_half_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readable_q <= '0;
      write_half_q <= 1'b0;
      read_half_q <= 1'b0;
      tready_q <= 1'b0;
    end else begin
      readable_q <= readable_d;
      write_half_q <= write_half_d;
      read_half_q <= read_half_q ^ read_release_i;
      tready_q <= tready_d;
    end
  end

  // write bus, delayed so that writes reach the ram ports as late as reads
  always_comb begin
    write_beat.valid = write_now;
    write_beat.half  = write_half_q;
    write_beat.slot  = pos_group[QuadIdxW];
    write_beat.quad  = pos_group[QuadIdxW-1:0];
    write_beat.index = pos_sample;
    write_beat.data  = s_axis_tdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= {write_valid_q[IngestWriteDelay-2:0], write_beat.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    write_pipe_q[0] <= write_beat;
    for (int s = 1; s < IngestWriteDelay; s++) begin
      write_pipe_q[s] <= write_pipe_q[s-1];
    end
  end

  always_comb begin
    write_o = write_pipe_q[IngestWriteDelay-1];
    write_o.valid = write_valid_q[IngestWriteDelay-1];
  end

  // descriptor of a firing start that passes the line check
  always_comb begin
    for (int c = 0; c < ChannelsMax; c++) begin
      channel_below[c] = (ChannelsW'(c) < start_cfg.channels);
    end
  end

  always_comb begin
    desc_o.samples = start_cfg.samples;
    desc_o.lines = start_cfg.lines;
    desc_o.depth = start_cfg.depth;
    desc_o.rho = start_cfg.rho;
    desc_o.alpha = start_cfg.alpha;
    desc_o.half_width_min = start_cfg.half_width_min;
    desc_o.shift = start_cfg.shift;
    desc_o.page = start_cfg.page;
    desc_o.mask = start_cfg.mask & channel_below;
    desc_o.paired = (start_cfg.channels > ChannelsW'(Lanes));
    desc_o.first_line = first_line;
    desc_o.group = s_axis_tuser_i[TuserGroupBit];
    desc_o.half = write_half_q;
  end

  assign desc_valid_o = open_start;
  assign fill_release_o = complete;
  assign fill_drop_o = drop_open;

  // events to the control unit
  assign commit_apply_o = start && commit_pending_i;
  assign firing_open_o = (state_q == StateWrite);
  assign firing_start_o = start;
  assign firing_start_page_o = start_cfg.page;
  assign firing_complete_o = complete;
  assign firing_drop_o = enable_drop || (start && line_bad);
  assign firing_drop_page_o = enable_drop ? page_q : start_cfg.page;
  assign firing_cut_o = cut;
  assign firing_cut_page_o = page_q;
  assign stray_beat_o = stray;

  // handshakes and the half handover
  `CFI_ASSERT(IngestDescTaken, desc_valid_o |-> desc_ready_i)
  `CFI_ASSERT(IngestWriteOwnHalf, write_now |-> !readable_q[write_half_q])
  `CFI_ASSERT(IngestReleaseReadable, read_release_i |-> readable_q[read_half_q])
  `CFI_ASSERT(IngestReadyFromState,
              $past(rst_ni) |-> tready_q == ((state_q != StateIdle) || !readable_q[write_half_q]))
  `CFI_ASSERT(IngestOneEnd, !(complete && drop_open))
  `CFI_ASSERT(IngestApplyOffered, commit_apply_o |-> commit_pending_i && enable_i)
  `CFI_ASSERT(IngestNothingWhileDisabled, !enable_i |-> !start && !write_now)
  `CFI_ASSERT(IngestDelayLongEnough, IngestWriteDelay >= 2)
  `CFI_ASSERT_KNOWN(IngestReadyKnown, s_axis_tready_o)
  `CFI_ASSERT(IngestBeatKnown, accept |-> !$isunknown(s_axis_tuser_i))
  `CFI_ASSERT_KNOWN(IngestEventsKnown, {firing_start_o, firing_complete_o, firing_drop_o,
                                        firing_cut_o, stray_beat_o, desc_valid_o, fill_release_o,
                                        fill_drop_o, commit_apply_o, write_o.valid})

  // position stays inside the firing
  `CFI_ASSERT(IngestGroupInRange, (state_q != StateIdle) |-> group_q <= group_last_q)
  `CFI_ASSERT(IngestSampleInRange, (state_q != StateIdle) |-> sample_q <= sample_last_q)

  // framing cases
  `CFI_COVER(IngestCutShort, cut && !line_bad)
  `CFI_COVER(IngestFirstLineDrop, start && line_bad && !cut)
  `CFI_COVER(IngestDoubleDrop, cut && line_bad)
  `CFI_COVER(IngestStartInDiscard, start && (state_q == StateDiscard))
  `CFI_COVER(IngestDiscardEnd, discard_end)
  `CFI_COVER(IngestEnableDrop, enable_drop)
  `CFI_COVER(IngestCommitApply, commit_apply_o)
  `CFI_COVER(IngestStrayAfterFiring, stray && enable_i)
  `CFI_COVER(IngestHalfStall, s_axis_tvalid_i && !tready_q)
  `CFI_COVER(IngestBackToBack, complete ##1 start)
  `CFI_COVER(IngestReleaseAndAccept, read_release_i ##1 write_now)

`ifndef SYNTHESIS
  // every descriptor ends in exactly one release or one drop
  logic [31:0] pushed_q;
  logic [31:0] ended_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      ended_q  <= '0;
    end else begin
      pushed_q <= pushed_q + 32'(desc_valid_o);
      ended_q  <= ended_q + 32'(fill_release_o) + 32'(fill_drop_o);
    end
  end
  `CFI_ASSERT(IngestDescEnds, (pushed_q - ended_q) == 32'(state_q == StateWrite))
`endif

endmodule
