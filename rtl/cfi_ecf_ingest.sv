`include "cfi_assert.svh"

module cfi_ecf_ingest
  import cfi_ecf_pkg::*;
#(
    localparam int unsigned Banks = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // sample stream
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [        31:0] s_axis_tdata_i,
    input  logic [TuserInW-1:0] s_axis_tuser_i,

    // control
    input  logic         enable_i,
    input  cfi_ecf_cfg_t active_cfg_i,
    input  cfi_ecf_cfg_t pending_cfg_i,
    input  logic         commit_pending_i,
    output logic         commit_apply_o,
    output logic         block_open_o,
    output logic         block_accepted_o,
    output logic         block_dropped_o,
    output logic         stray_beat_o,
    output logic         page_hold_o,
    output logic         page_hold_page_o,
    output logic         page_drop_o,
    output logic         page_drop_page_o,

    // corner-turn writes
    output logic                        write_o,
    output logic        [BankAddrW-1:0] write_addr_o,
    output cfi_ecf_iq_t                 write_data_o,
    output logic                        write_release_o,
    input  logic        [    Banks-1:0] write_ready_i,

    // block descriptors
    output logic          desc_valid_o,
    input  logic          desc_ready_i,
    output cfi_ecf_desc_t desc_o
);

  // framing state
  logic open_q;
  logic tready_q;
  logic bank_q;
  cfi_ecf_cfg_t cfg_q;
  logic [PixelIdxW-1:0] pixel_q;
  logic [PixelIdxW-1:0] pixel_last_q;
  logic [FrameIdxW-1:0] frame_q;
  logic [FrameIdxW-1:0] frame_last_q;
  logic frame_due_q;
  logic [BankAddrW-1:0] addr_q;

  // outputs
  logic write_q;
  logic [BankAddrW-1:0] write_addr_q;
  cfi_ecf_iq_t write_data_q;
  logic write_release_q;
  logic desc_bank_q;
  logic block_accepted_q;
  logic block_dropped_q;
  logic stray_beat_q;
  logic page_hold_q;
  logic page_hold_page_q;
  logic page_drop_q;
  logic page_drop_page_q;

  // beat decode
  logic accept;
  logic block_start;
  logic in_block_beat;
  logic framing_error;
  logic beat_written;
  logic cut_short;
  logic disable_drop;
  logic drop;
  logic block_done;
  logic stray;
  logic bank_d;
  logic tready_d;

  // position of the beat being taken
  cfi_ecf_cfg_t block_cfg;
  logic [PixelIdxW-1:0] pos_pixel;
  logic [FrameIdxW-1:0] pos_frame;
  logic [PixelIdxW-1:0] lim_pixel;
  logic [FrameIdxW-1:0] lim_frame;
  logic pixel_end;
  logic frame_end;

  // beats while ENABLE is 0 are taken and discarded, so ready ignores ENABLE
  assign s_axis_tready_o = tready_q;
  assign accept = s_axis_tvalid_i && tready_q;
  assign block_start = accept && enable_i && s_axis_tuser_i[TuserBlockBit];
  assign in_block_beat = accept && enable_i && !s_axis_tuser_i[TuserBlockBit] && open_q;
  assign framing_error = in_block_beat && (s_axis_tuser_i[TuserFrameBit] != frame_due_q);
  assign beat_written = in_block_beat && !framing_error;
  assign cut_short = block_start && open_q;
  assign disable_drop = !enable_i && open_q;
  assign drop = framing_error || cut_short || disable_drop;
  assign stray = accept && !block_start && !beat_written;

  // configuration of a new block, with the commit bypass
  assign block_cfg = commit_pending_i ? pending_cfg_i : active_cfg_i;

  assign pos_pixel = block_start ? '0 : pixel_q;
  assign pos_frame = block_start ? '0 : frame_q;

  always_comb begin
    lim_pixel = pixel_last_q;
    lim_frame = frame_last_q;
    if (block_start) begin
      lim_pixel = PixelIdxW'(block_cfg.pixels - 1'b1);
      lim_frame = FrameIdxW'(block_cfg.frames - 1'b1);
    end
  end

  assign pixel_end = (pos_pixel == lim_pixel);
  assign frame_end = (pos_frame == lim_frame);
  assign block_done = beat_written && pixel_end && frame_end;

  // registered ready, granted for the bank that the next beat would write
  assign bank_d = bank_q ^ block_done;
  assign tready_d = write_ready_i[bank_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= tready_d;
    end
  end

  // block state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      bank_q <= 1'b0;
      cfg_q <= CfgReset;
      pixel_last_q <= PixelIdxW'(CfgReset.pixels - 1'b1);
      frame_last_q <= FrameIdxW'(CfgReset.frames - 1'b1);
    end else begin
      if (block_start) begin
        open_q <= 1'b1;
        cfg_q <= block_cfg;
        pixel_last_q <= lim_pixel;
        frame_last_q <= lim_frame;
      end else if (drop || block_done) begin
        open_q <= 1'b0;
      end
      if (block_done) begin
        bank_q <= !bank_q;
      end
    end
  end

  // position and write address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_q <= '0;
      frame_q <= '0;
      frame_due_q <= 1'b0;
      addr_q <= '0;
    end else if (block_start || beat_written) begin
      pixel_q <= pixel_end ? '0 : pos_pixel + 1'b1;
      frame_q <= pixel_end ? pos_frame + 1'b1 : pos_frame;
      frame_due_q <= pixel_end;
      addr_q <= block_start ? BankAddrW'(1) : addr_q + 1'b1;
    end
  end

  // corner-turn write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_release_q <= 1'b0;
      desc_bank_q <= 1'b0;
    end else begin
      write_q <= block_start || beat_written;
      write_release_q <= block_done;
      if (block_done) begin
        desc_bank_q <= bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_addr_q <= block_start ? '0 : addr_q;
    write_data_q <= cfi_ecf_iq_t'(s_axis_tdata_i);
  end

  // control events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_accepted_q <= 1'b0;
      block_dropped_q <= 1'b0;
      stray_beat_q <= 1'b0;
      page_hold_q <= 1'b0;
      page_hold_page_q <= 1'b0;
      page_drop_q <= 1'b0;
      page_drop_page_q <= 1'b0;
    end else begin
      block_accepted_q <= block_done;
      block_dropped_q <= drop;
      stray_beat_q <= stray;
      page_hold_q <= block_start;
      if (block_start) begin
        page_hold_page_q <= block_cfg.start_page;
      end
      page_drop_q <= drop;
      if (drop) begin
        page_drop_page_q <= cfg_q.start_page;
      end
    end
  end

  assign commit_apply_o = block_start && commit_pending_i;
  assign block_open_o = open_q;
  assign block_accepted_o = block_accepted_q;
  assign block_dropped_o = block_dropped_q;
  assign stray_beat_o = stray_beat_q;
  assign page_hold_o = page_hold_q;
  assign page_hold_page_o = page_hold_page_q;
  assign page_drop_o = page_drop_q;
  assign page_drop_page_o = page_drop_page_q;
  assign write_o = write_q;
  assign write_addr_o = write_addr_q;
  assign write_data_o = write_data_q;
  assign write_release_o = write_release_q;
  assign desc_valid_o = write_release_q;
  assign desc_o = '{cfg: cfg_q, bank: desc_bank_q};

  // handshakes and grants
  `CFI_ASSERT(IngestDescTaken, desc_valid_o |-> desc_ready_i)
  `CFI_ASSERT(IngestReleaseWithWrite, write_release_o |-> write_o)
  `CFI_ASSERT(IngestApplyOffered, commit_apply_o |-> commit_pending_i && enable_i)
  `CFI_ASSERT(IngestOneEnd, !(drop && block_done))
  `CFI_ASSERT(IngestNothingWhileDisabled, !enable_i |-> !block_start && !beat_written)
  `CFI_ASSERT_KNOWN(IngestReadyKnown, s_axis_tready_o)
  `CFI_ASSERT(IngestBeatKnown, s_axis_tvalid_i && s_axis_tready_o |-> !$isunknown(s_axis_tuser_i))
  `CFI_ASSERT_KNOWN(IngestEventsKnown, {write_o, desc_valid_o, page_hold_o, page_drop_o,
                                        block_dropped_o, stray_beat_o})

  // framing counters stay inside the block
  `CFI_ASSERT(IngestPixelInRange, open_q |-> pixel_q <= pixel_last_q)
  `CFI_ASSERT(IngestFrameInRange, open_q |-> frame_q <= frame_last_q)
  `CFI_ASSERT(IngestFrameDue, open_q |-> frame_due_q == (pixel_q == '0))
  `CFI_ASSERT(IngestNotAtStart, open_q |-> addr_q != '0)

  // framing cases
  `CFI_COVER(IngestCutShort, cut_short)
  `CFI_COVER(IngestFramingError, framing_error)
  `CFI_COVER(IngestEarlyFrameStart, framing_error && !frame_due_q)
  `CFI_COVER(IngestMissingFrameStart, framing_error && frame_due_q)
  `CFI_COVER(IngestDisableDrop, disable_drop)
  `CFI_COVER(IngestCommitApply, commit_apply_o)
  `CFI_COVER(IngestCommitAtCutShort, commit_apply_o && cut_short)
  `CFI_COVER(IngestStrayAfterBlock, stray && enable_i && !open_q)
  `CFI_COVER(IngestBankStall, s_axis_tvalid_i && !tready_q)
  `CFI_COVER(IngestBackToBack, block_done ##1 block_start)

`ifndef SYNTHESIS
  // write address is the plain counter n*P + p
  logic [31:0] expected_addr;
  logic [31:0] block_samples;
  assign expected_addr = 32'(frame_q) * 32'(cfg_q.pixels) + 32'(pixel_q);
  assign block_samples = 32'(cfg_q.frames) * 32'(cfg_q.pixels);
  `CFI_ASSERT(IngestAddrCounter, open_q |-> 32'(addr_q) == expected_addr)
  `CFI_ASSERT(IngestAddrInBlock, write_o |-> 32'(write_addr_o) < block_samples)
  `CFI_ASSERT(
      IngestLimits,
      (32'(pixel_last_q) + 1 == 32'(cfg_q.pixels)) && (32'(frame_last_q) + 1 == 32'(cfg_q.frames)))
  `CFI_ASSERT(IngestReleaseFull, write_release_q |-> addr_q == BankAddrW'(block_samples))
  `CFI_ASSERT(IngestDescBank, desc_valid_o |-> desc_bank_q != bank_q)

  // every hold ends in exactly one drop or one descriptor while the block is open
  logic [31:0] holds_q;
  logic [31:0] ends_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q <= '0;
      ends_q  <= '0;
    end else begin
      holds_q <= holds_q + 32'(page_hold_o);
      ends_q  <= ends_q + 32'(page_drop_o) + 32'(desc_valid_o);
    end
  end
  `CFI_ASSERT(IngestHoldEnds, holds_q - ends_q <= 32'd1)
  `CFI_ASSERT(IngestHoldOpen,
              !page_hold_o && !page_drop_o && !desc_valid_o |-> (holds_q - ends_q) == 32'(open_q))
`endif

endmodule
