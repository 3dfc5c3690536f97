`include "cfi_assert.svh"

module cfi_ecf_filter
  import cfi_ecf_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                s_valid_i,
    output logic                                s_ready_o,
    input  cfi_ecf_filt_in_t                    s_beat_i,
    input  logic                                basis_write_i,
    input  logic                                basis_page_i,
    input  logic               [BasisAddrW-1:0] basis_addr_i,
    input  logic               [ BasisRowW-1:0] basis_data_i,
    output logic                                page_release_o,
    output logic                                page_release_page_o,
    output logic                                m_valid_o,
    input  logic                                m_ready_i,
    output cfi_ecf_filt_beat_t                  m_beat_o
);

  // the rank never exceeds K - 2, so the last two vectors of a row are never read
  localparam int unsigned Vectors = VectorsMax - 2;
  localparam int unsigned RowW = Vectors * BasisWordW;
  localparam int unsigned ProjW = 36;
  localparam int unsigned ProjFrac = 16;
  localparam int unsigned Slots = 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned ReadStage = 1;
  localparam int unsigned QueueStage = 3;
  localparam int unsigned LoadStage = ReadStage;
  localparam int unsigned OutStage = 8;
  localparam int unsigned BufferDepth = Slots * FramesMax;
  localparam int unsigned BufferAddrW = SlotW + FrameIdxW;
  localparam int unsigned PageRows = Pages * FramesMax;
  localparam int unsigned PageAddrW = 1 + BasisAddrW;

  typedef logic [Vectors-1:0][2*ProjW-1:0] coef_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [FramesW-1:0] frames;
    logic [RankW-1:0] rank;
    logic page;
    logic [GainW-1:0] gain;
    logic block_first;
    logic block_last;
  } pixel_desc_t;

  typedef struct packed {
    pixel_desc_t desc;
    logic [FrameIdxW-1:0] index;
    logic first;
    logic last;
    cfi_ecf_iq_t x;
  } proj_stage_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [FrameIdxW-1:0] index;
    logic page;
    logic [RankW-1:0] rank;
    logic [GainW-1:0] gain;
    logic first;
    cfi_ecf_mark_t mark;
  } sub_stage_t;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return (slot == SlotW'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // input buffer
  logic in_valid;
  logic in_ready;
  logic in_accept;
  cfi_ecf_filt_in_t in_beat;

  cfi_skid #(
      .Width($bits(cfi_ecf_filt_in_t))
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

  // subtraction sequencer state, read by the writer
  logic seq_valid_q;
  pixel_desc_t seq_desc_q;
  logic [FrameIdxW-1:0] seq_index_q;
  logic seq_last;
  logic seq_issue;
  logic seq_done;
  logic out_credit;

  // writer
  logic [FramesW-1:0] block_frames_q;
  logic [RankW-1:0] block_rank_q;
  logic block_page_q;
  logic [GainW-1:0] block_gain_q;
  logic [SlotW-1:0] write_slot_q;
  logic [FrameIdxW-1:0] write_index_q;
  logic pixel_block_first_q;
  logic [Slots-1:0] pending_q;

  logic in_block_first;
  logic [FramesW-1:0] in_frames;
  logic [RankW-1:0] in_rank;
  logic in_page;
  logic [GainW-1:0] in_gain;
  logic in_last;
  logic in_pixel_block_first;
  logic write_pending;
  logic overwrite_ok;
  logic slot_free;

  // the block's first beat sets N, k, page and gain for the block
  assign in_block_first = in_beat.beat.mark.block_first;
  assign in_frames = in_block_first ? in_beat.beat.cfg.frames : block_frames_q;
  assign in_rank = in_block_first ? in_beat.basis.rank : block_rank_q;
  assign in_page = in_block_first ? in_beat.basis.page : block_page_q;
  assign in_gain = in_block_first ? in_beat.beat.cfg.gain : block_gain_q;
  assign in_last = (write_index_q == FrameIdxW'(in_frames - 1'b1));
  assign in_pixel_block_first = (write_index_q == '0) ? in_block_first : pixel_block_first_q;

  // A slot still being subtracted may take the samples that the sequencer has already issued. Its last
  // sample waits for the slot to drain, so a slot never holds two projected pixels.
  assign overwrite_ok = seq_valid_q && (seq_desc_q.slot == write_slot_q)
                        && (seq_index_q > write_index_q) && !in_last;
  assign write_pending = |(pending_q & (Slots'(1) << write_slot_q));
  assign slot_free = !write_pending || overwrite_ok;
  assign in_ready = slot_free;
  assign in_accept = in_valid && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_frames_q <= CfgReset.frames;
      block_rank_q <= '0;
      block_page_q <= 1'b0;
      block_gain_q <= '0;
      write_slot_q <= '0;
      write_index_q <= '0;
      pixel_block_first_q <= 1'b0;
    end else if (in_accept) begin
      block_frames_q <= in_frames;
      block_rank_q <= in_rank;
      block_page_q <= in_page;
      block_gain_q <= in_gain;
      pixel_block_first_q <= in_pixel_block_first;
      if (in_last) begin
        write_index_q <= '0;
        write_slot_q  <= next_slot(write_slot_q);
      end else begin
        write_index_q <= write_index_q + 1'b1;
      end
    end
  end

  // ensemble buffer, written one cycle after the writer takes the sample
  logic buffer_write_q;
  logic [BufferAddrW-1:0] buffer_write_addr_q;
  cfi_ecf_iq_t buffer_write_data_q;
  logic buffer_read;
  logic [BufferAddrW-1:0] buffer_read_addr;
  cfi_ecf_iq_t buffer_read_data;

  logic [OutStage:0] sub_valid_q;
  sub_stage_t sub_q[OutStage+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_write_q <= 1'b0;
    end else begin
      buffer_write_q <= in_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_write_addr_q <= {write_slot_q, write_index_q};
    buffer_write_data_q <= in_beat.beat.iq;
  end

  assign buffer_read = sub_valid_q[0];
  assign buffer_read_addr = {sub_q[0].slot, sub_q[0].index};

  // One memory of exactly one pixel for each slot, so that no address can pass the end of the buffer. A
  // read of a slot out of range gets zero and is flagged by the assertions below.
  logic [SlotW-1:0] buffer_read_slot_q;
  logic [Slots-1:0] slot_read;
  logic [Slots-1:0] slot_write;
  cfi_ecf_iq_t slot_read_data[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_read_slot_q <= '0;
    end else if (buffer_read) begin
      buffer_read_slot_q <= sub_q[0].slot;
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_buffer
    assign slot_read[slot] = buffer_read && (sub_q[0].slot == SlotW'(slot));
    assign slot_write[slot] = buffer_write_q
                              && (buffer_write_addr_q[BufferAddrW-1:FrameIdxW] == SlotW'(slot));

    cfi_sram_1r1w #(
        .Depth(FramesMax),
        .Width($bits(cfi_ecf_iq_t))
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (slot_read[slot]),
        .read_addr_i (sub_q[0].index),
        .read_data_o (slot_read_data[slot]),
        .write_i     (slot_write[slot]),
        .write_addr_i(buffer_write_addr_q[FrameIdxW-1:0]),
        .write_data_i(buffer_write_data_q),
        .write_mask_i('1)
    );
  end

  always_comb begin
    buffer_read_data = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (buffer_read_slot_q == SlotW'(slot)) begin
        buffer_read_data = slot_read_data[slot];
      end
    end
  end

  // basis pages, one read copy for each pass
  logic [PageAddrW-1:0] store_write_addr;
  logic proj_read;
  logic [PageAddrW-1:0] proj_read_addr;
  logic [RowW-1:0] proj_row;
  logic sub_read;
  logic [PageAddrW-1:0] sub_read_addr;
  logic [RowW-1:0] sub_row;

  assign store_write_addr = {basis_page_i, basis_addr_i};

  cfi_sram_1r1w #(
      .Depth(PageRows),
      .Width(RowW)
  ) u_proj_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (proj_read),
      .read_addr_i (proj_read_addr),
      .read_data_o (proj_row),
      .write_i     (basis_write_i),
      .write_addr_i(store_write_addr),
      .write_data_i(basis_data_i[RowW-1:0]),
      .write_mask_i('1)
  );

  cfi_sram_1r1w #(
      .Depth(PageRows),
      .Width(RowW)
  ) u_sub_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (sub_read),
      .read_addr_i (sub_read_addr),
      .read_data_o (sub_row),
      .write_i     (basis_write_i),
      .write_addr_i(store_write_addr),
      .write_data_i(basis_data_i[RowW-1:0]),
      .write_mask_i('1)
  );

  logic unused_vectors;
  assign unused_vectors = ^basis_data_i[BasisRowW-1:RowW];

  // projection pipeline up to the row data
  logic [QueueStage:0] proj_valid_q;
  proj_stage_t proj_q[QueueStage+1];
  proj_stage_t proj_entry;

  always_comb begin
    proj_entry.desc.slot = write_slot_q;
    proj_entry.desc.frames = in_frames;
    proj_entry.desc.rank = in_rank;
    proj_entry.desc.page = in_page;
    proj_entry.desc.gain = in_gain;
    proj_entry.desc.block_first = in_pixel_block_first;
    proj_entry.desc.block_last = in_beat.beat.mark.block_last;
    proj_entry.index = write_index_q;
    proj_entry.first = (write_index_q == '0);
    proj_entry.last = in_last;
    proj_entry.x = in_beat.beat.iq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proj_valid_q <= '0;
    end else begin
      proj_valid_q <= {proj_valid_q[QueueStage-1:0], in_accept};
    end
  end

  always_ff @(posedge clk_i) begin
    proj_q[0] <= proj_entry;
    for (int stage = 1; stage <= QueueStage; stage++) begin
      proj_q[stage] <= proj_q[stage-1];
    end
  end

  assign proj_read = proj_valid_q[0];
  assign proj_read_addr = {proj_q[0].desc.page, proj_q[0].index};

  // projection datapath
  logic proj_done;
  logic [SlotW-1:0] proj_done_slot;
  coef_t proj_c;

  cfi_ecf_flt_proj #(
      .Vectors (Vectors),
      .ProjW   (ProjW),
      .ProjFrac(ProjFrac),
      .SlotW   (SlotW)
  ) u_proj (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (proj_valid_q[ReadStage]),
      .first_i    (proj_q[ReadStage].first),
      .last_i     (proj_q[ReadStage].last),
      .slot_i     (proj_q[ReadStage].desc.slot),
      .rank_i     (proj_q[ReadStage].desc.rank),
      .x_i        (proj_q[ReadStage].x),
      .row_i      (proj_row),
      .done_o     (proj_done),
      .done_slot_o(proj_done_slot),
      .c_o        (proj_c)
  );

  // The sequencer takes a pixel two cycles after its last sample reaches this stage, and its first
  // sample then loads the coefficients in the cycle after the projection writes them.
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  pixel_desc_t queue_head;

  assign queue_push = proj_valid_q[QueueStage] && proj_q[QueueStage].last;

  cfi_fifo #(
      .Width($bits(pixel_desc_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_data_i(proj_q[QueueStage].desc),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // coefficients of each slot, and the working set of the pixel being subtracted
  coef_t c_store_q[Slots];
  coef_t c_slot;
  coef_t c_work_q;
  logic [Slots-1:0] c_ready_q;
  logic c_load;

  assign c_load = sub_valid_q[LoadStage] && sub_q[LoadStage].first;

  always_comb begin
    c_slot = c_store_q[0];
    for (int slot = 1; slot < Slots; slot++) begin
      if (sub_q[LoadStage].slot == SlotW'(slot)) begin
        c_slot = c_store_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (proj_done) begin
      c_store_q[proj_done_slot] <= proj_c;
    end
    if (c_load) begin
      c_work_q <= c_slot;
    end
  end

  // subtraction sequencer
  sub_stage_t sub_entry;

  assign seq_last  = (seq_index_q == FrameIdxW'(seq_desc_q.frames - 1'b1));
  assign seq_issue = seq_valid_q && out_credit;
  assign seq_done  = seq_issue && seq_last;
  assign queue_pop = !queue_empty && (!seq_valid_q || seq_done);

  always_comb begin
    sub_entry.slot = seq_desc_q.slot;
    sub_entry.index = seq_index_q;
    sub_entry.page = seq_desc_q.page;
    sub_entry.rank = seq_desc_q.rank;
    sub_entry.gain = seq_desc_q.gain;
    sub_entry.first = (seq_index_q == '0);
    sub_entry.mark.block_first = seq_desc_q.block_first && (seq_index_q == '0);
    sub_entry.mark.block_last = seq_desc_q.block_last && seq_last;
    sub_entry.mark.pixel_first = (seq_index_q == '0);
    sub_entry.mark.pixel_last = seq_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_desc_q  <= '0;
      seq_index_q <= '0;
    end else begin
      if (queue_pop) begin
        seq_valid_q <= 1'b1;
        seq_desc_q  <= queue_head;
        seq_index_q <= '0;
      end else if (seq_done) begin
        seq_valid_q <= 1'b0;
      end else if (seq_issue) begin
        seq_index_q <= seq_index_q + 1'b1;
      end
    end
  end

  // slot and coefficient ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      c_ready_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (in_accept && in_last && write_slot_q == SlotW'(slot)) begin
          pending_q[slot] <= 1'b1;
        end else if (seq_done && seq_desc_q.slot == SlotW'(slot)) begin
          pending_q[slot] <= 1'b0;
        end
        if (proj_done && proj_done_slot == SlotW'(slot)) begin
          c_ready_q[slot] <= 1'b1;
        end else if (c_load && sub_q[LoadStage].slot == SlotW'(slot)) begin
          c_ready_q[slot] <= 1'b0;
        end
      end
    end
  end

  // subtraction pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q <= '0;
    end else begin
      sub_valid_q <= {sub_valid_q[OutStage-1:0], seq_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    sub_q[0] <= sub_entry;
    for (int stage = 1; stage <= OutStage; stage++) begin
      sub_q[stage] <= sub_q[stage-1];
    end
  end

  assign sub_read = sub_valid_q[0];
  assign sub_read_addr = {sub_q[0].page, sub_q[0].index};

  cfi_ecf_filt_t sub_y;

  cfi_ecf_flt_sub #(
      .Vectors (Vectors),
      .ProjW   (ProjW),
      .ProjFrac(ProjFrac)
  ) u_sub (
      .clk_i (clk_i),
      .rank_i(sub_q[ReadStage].rank),
      .row_i (sub_row),
      .x_i   (buffer_read_data),
      .c_i   (c_work_q),
      .y_o   (sub_y)
  );

  // the page is free once the block's last row read has been taken
  logic page_release_q;
  logic page_release_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_release_q <= 1'b0;
      page_release_page_q <= 1'b0;
    end else begin
      page_release_q <= sub_valid_q[0] && sub_q[0].mark.block_last;
      page_release_page_q <= sub_q[0].page;
    end
  end

  assign page_release_o = page_release_q;
  assign page_release_page_o = page_release_page_q;

  // output queue
  cfi_ecf_filt_beat_t out_beat;

  assign out_beat.gain = sub_q[OutStage].gain;
  assign out_beat.rank = sub_q[OutStage].rank;
  assign out_beat.mark = sub_q[OutStage].mark;
  assign out_beat.y = sub_y;

  cfi_ecf_flt_out #(
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reserve_i  (seq_issue),
      .credit_o   (out_credit),
      .push_i     (sub_valid_q[OutStage]),
      .push_beat_i(out_beat),
      .m_valid_o  (m_valid_o),
      .m_ready_i  (m_ready_i),
      .m_beat_o   (m_beat_o)
  );

  // handshakes
  `CFI_ASSERT_KNOWN(FilterReleaseKnown, page_release_o)
  `CFI_ASSERT_HANDSHAKE(FilterIn, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(FilterOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(FilterOutKnown, m_valid_o |-> !$isunknown(m_beat_o))
  `CFI_ASSERT(FilterStoreWriteKnown, basis_write_i |-> !$isunknown(store_write_addr))

  // framing of the incoming pixels
  `CFI_ASSERT(FilterPixelFirst,
              in_accept |-> in_beat.beat.mark.pixel_first == (write_index_q == '0))
  `CFI_ASSERT(FilterPixelLast, in_accept |-> in_beat.beat.mark.pixel_last == in_last)
  `CFI_ASSERT(FilterBlockFirstAligned, in_accept && in_block_first |-> write_index_q == '0)
  `CFI_ASSERT(FilterBlockLastAligned, in_accept && in_beat.beat.mark.block_last |-> in_last)
  `CFI_ASSERT(
      FilterFramesLegal,
      in_accept && in_block_first |-> in_frames >= FramesW'(FramesMin) && in_frames <= FramesW'(FramesMax))
  `CFI_ASSERT(FilterRankLegal, in_accept && in_block_first |-> in_rank <= RankW'(Vectors))

  // buffer, coefficient and queue invariants
  `CFI_ASSERT(FilterPendingDisjoint, !(in_accept && in_last && write_pending))
  `CFI_ASSERT(FilterSlotRange, write_slot_q < SlotW'(Slots))
  `CFI_ASSERT(FilterReadSlotRange, buffer_read |-> sub_q[0].slot < SlotW'(Slots))
  `CFI_ASSERT(FilterQueueSlotRange, seq_valid_q |-> seq_desc_q.slot < SlotW'(Slots))
  `CFI_ASSERT(FilterBufferNoCollision,
              !(buffer_write_q && buffer_read && buffer_write_addr_q == buffer_read_addr))
  `CFI_ASSERT(FilterCoefReady, c_load |-> c_ready_q[sub_q[LoadStage].slot])
  `CFI_ASSERT(FilterCoefNotOverwritten, proj_done |-> !c_ready_q[proj_done_slot])
  `CFI_ASSERT(FilterSequencedPending, seq_issue |-> pending_q[seq_desc_q.slot])
  `CFI_ASSERT(FilterQueueBound, queue_push |-> !queue_full)
  `CFI_ASSERT(FilterQueueCount, queue_count <= $bits(queue_count)'(Slots))
  `CFI_ASSERT(
      FilterStoreNoCollision,
      !(basis_write_i && (proj_read && proj_read_addr == store_write_addr || sub_read && sub_read_addr == store_write_addr)))

  // cases worth reaching
  `CFI_COVER(FilterOverwriteDuringRead, in_accept && overwrite_ok)
  `CFI_COVER(FilterSlotWait, in_valid && !slot_free)
  `CFI_COVER(FilterCreditWait, seq_valid_q && !out_credit)
  `CFI_COVER(FilterBackToBack, seq_done && queue_pop)
  `CFI_COVER(FilterBlockToBlock, seq_done && queue_pop && seq_desc_q.block_last)
  `CFI_COVER(FilterFramesChange, seq_done && queue_pop && queue_head.frames != seq_desc_q.frames)
  `CFI_COVER(FilterRankZero, seq_issue && seq_desc_q.rank == '0)
  `CFI_COVER(FilterRankTop, seq_issue && seq_desc_q.rank == RankW'(Vectors))
  `CFI_COVER(FilterReleaseAndWrite, page_release_o && basis_write_i)

`ifndef SYNTHESIS
  // every buffered sample is read exactly once before it is overwritten
  logic [BufferDepth-1:0] unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else begin
      if (buffer_read) begin
        unread_q[buffer_read_addr] <= 1'b0;
      end
      if (buffer_write_q) begin
        unread_q[buffer_write_addr_q] <= 1'b1;
      end
    end
  end

  `CFI_ASSERT(FilterBufferNoOverwrite, buffer_write_q |-> !unread_q[buffer_write_addr_q])
  `CFI_ASSERT(FilterBufferReadWritten, buffer_read |-> unread_q[buffer_read_addr])

  // one release a block, in block order, with the block's page
  logic check_pages_q[$];
  int unsigned blocks_started_q;
  int unsigned blocks_released_q;
  int unsigned blocks_finished_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pages_q.delete();
      blocks_started_q  <= 0;
      blocks_released_q <= 0;
      blocks_finished_q <= 0;
    end else begin
      if (in_accept && in_block_first) begin
        check_pages_q.push_back(in_page);
        blocks_started_q <= blocks_started_q + 1;
      end
      if (page_release_o) begin
        if (check_pages_q.size() == 0) begin
          $fatal(1, "page %0d released with no block in flight in %m", page_release_page_o);
        end else if (check_pages_q.pop_front() != page_release_page_o) begin
          $fatal(1, "page %0d released out of block order in %m", page_release_page_o);
        end
        blocks_released_q <= blocks_released_q + 1;
      end
      if (sub_valid_q[OutStage] && sub_q[OutStage].mark.block_last) begin
        blocks_finished_q <= blocks_finished_q + 1;
      end
    end
  end

  `CFI_ASSERT(FilterReleaseOnce, blocks_released_q <= blocks_started_q)
  `CFI_ASSERT(
      FilterReleaseBeforeFinish,
      sub_valid_q[OutStage] && sub_q[OutStage].mark.block_last |-> blocks_released_q >= blocks_finished_q + 1)

  // orthogonality of every output pixel to its basis
  cfi_ecf_flt_check #(
      .Vectors (Vectors),
      .ProjW   (ProjW),
      .ProjFrac(ProjFrac)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (c_load),
      .c_i        (c_slot),
      .row_valid_i(sub_valid_q[ReadStage]),
      .row_i      (sub_row),
      .valid_i    (sub_valid_q[OutStage]),
      .rank_i     (sub_q[OutStage].rank),
      .first_i    (sub_q[OutStage].mark.pixel_first),
      .last_i     (sub_q[OutStage].mark.pixel_last),
      .y_i        (sub_y)
  );
`endif

endmodule
