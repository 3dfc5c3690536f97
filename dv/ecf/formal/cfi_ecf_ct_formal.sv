module cfi_ecf_ct_formal
  import cfi_ecf_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                s_axis_tvalid_i,
    input logic [TuserInW-1:0] s_axis_tuser_i,
    input logic                enable_i,
    input logic                commit_request_i,
    input logic [         1:0] shape_sel_i,
    input logic                m_ready_i
);

  localparam int unsigned BankDepth = 16;
  localparam int unsigned Shapes = 4;
  localparam int unsigned TagW = 4;
  localparam logic [PixelsW-1:0] ShapePixels[Shapes] = '{2, 3, 2, 4};
  localparam logic [FramesW-1:0] ShapeFrames[Shapes] = '{2, 2, 4, 3};

  logic init_q = 1'b1;

  cfi_ecf_cfg_t active_cfg_q;
  cfi_ecf_cfg_t pending_cfg;
  logic pending_q;
  logic commit_apply;

  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic write;
  logic [BankAddrW-1:0] write_addr;
  cfi_ecf_iq_t write_data;
  logic write_release;
  logic [1:0] write_ready;
  logic desc_valid;
  logic desc_ready;
  cfi_ecf_desc_t desc;
  logic m_valid;
  cfi_ecf_beat_t m_beat;

  localparam int unsigned ReleasedDepth = 4;

  logic block_start_in;
  logic [TagW-1:0] starts_q;
  logic [TagW-1:0] read_blocks_q;
  logic [TagW-1:0] released_tag_q[ReleasedDepth];
  logic [1:0] released_wr_q;
  logic [1:0] released_rd_q;
  logic [2:0] released_count_q;
  logic [TagW-1:0] block_tag_q;
  logic take_first;
  logic [TagW-1:0] beat_tag;
  logic [TagW-1:0] expected_tag;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // configuration offered for the next commit, P x N of 4 to 12 samples
  always_comb begin
    pending_cfg = CfgReset;
    pending_cfg.pixels = ShapePixels[shape_sel_i];
    pending_cfg.frames = ShapeFrames[shape_sel_i];
  end

  // control: a pending commit applies at once while disabled, else at the ingest's block start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= CfgReset;
      active_cfg_q.pixels <= ShapePixels[0];
      active_cfg_q.frames <= ShapeFrames[0];
      pending_q <= 1'b0;
    end else begin
      if (pending_q && (!enable_i || commit_apply)) begin
        active_cfg_q <= pending_cfg;
      end
      if (commit_request_i) begin
        pending_q <= 1'b1;
      end else if (pending_q && (!enable_i || commit_apply)) begin
        pending_q <= 1'b0;
      end
    end
  end

  // every sample carries the index of its block among all block starts, dropped blocks included
  assign block_start_in = s_axis_tvalid_i && s_axis_tready && enable_i
                          && s_axis_tuser_i[TuserBlockBit];
`ifdef CFI_FORMAL_ORDER
  // the order task also writes each sample's position in its block above the tag
  localparam int unsigned PosW = $clog2(BankDepth);

  logic [PosW-1:0] pos_q;
  logic [PosW-1:0] beat_pos;

  assign beat_pos = block_start_in ? '0 : pos_q;
  assign s_axis_tdata = 32'({beat_pos, starts_q + TagW'(block_start_in)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (s_axis_tvalid_i && s_axis_tready && enable_i) begin
      pos_q <= beat_pos + 1'b1;
    end
  end
`else
  assign s_axis_tdata = 32'(starts_q + TagW'(block_start_in));
`endif
  assign take_first = m_valid && m_ready_i && m_beat.mark.block_first;
  assign beat_tag   = TagW'(m_beat.iq);

  // the tags of released blocks in release order, and the tag of the block being read out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
      read_blocks_q <= '0;
      released_wr_q <= '0;
      released_rd_q <= '0;
      released_count_q <= '0;
      block_tag_q <= '0;
    end else begin
      starts_q <= starts_q + TagW'(block_start_in);
      if (write_release) begin
        released_tag_q[released_wr_q] <= starts_q;
        released_wr_q <= released_wr_q + 1'b1;
      end
      if (take_first) begin
        read_blocks_q <= read_blocks_q + 1'b1;
        block_tag_q   <= released_tag_q[released_rd_q];
        released_rd_q <= released_rd_q + 1'b1;
      end
      released_count_q <= released_count_q + 3'(write_release) - 3'(take_first);
    end
  end

  cfi_ecf_ingest u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .enable_i        (enable_i),
      .active_cfg_i    (active_cfg_q),
      .pending_cfg_i   (pending_cfg),
      .commit_pending_i(pending_q),
      .commit_apply_o  (commit_apply),
      .block_open_o    (),
      .block_accepted_o(),
      .block_dropped_o (),
      .stray_beat_o    (),
      .page_hold_o     (),
      .page_hold_page_o(),
      .page_drop_o     (),
      .page_drop_page_o(),
      .write_o         (write),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_release_o (write_release),
      .write_ready_i   (write_ready),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc)
  );

  cfi_ecf_corner_turn #(
      .BankDepth(BankDepth)
  ) u_corner_turn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data),
      .write_release_i(write_release),
      .write_ready_o  (write_ready),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .m_valid_o      (m_valid),
      .m_ready_i      (m_ready_i),
      .m_beat_o       (m_beat)
  );

  FormalAddrInBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!write || (32'(write_addr) < BankDepth)));

`ifdef CFI_FORMAL_DATA
  // write ordering seen in the data: every sample of a block read carries the tag of the block
  // released in that place, so no dropped or stale data and no block out of order reaches the output
  assign expected_tag = m_beat.mark.block_first ? released_tag_q[released_rd_q] : block_tag_q;

  FormalBlockData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_valid || (beat_tag == expected_tag)));
  FormalNoBlockUnreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_valid || !m_beat.mark.block_first || (released_count_q != '0)));
  FormalTagRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_count_q <= 3'(ReleasedDepth)));

  // the depth of the data task reaches a third block read back to back with the second
  FormalSecondBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (m_valid && m_ready_i && m_beat.mark.block_last && (read_blocks_q == TagW'(2))));
  FormalThirdBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (m_valid && m_ready_i && m_beat.mark.block_last && (read_blocks_q == TagW'(3))));
`else
  assign expected_tag = '0;
`endif

`ifdef CFI_FORMAL_ORDER
  // unbounded order: each read carries the tag of the block started in its place in release order and
  // the position of its sample in the pixel-major walk, and every beat leaves with the word of its read
  localparam int unsigned WordW = PosW + TagW;

  localparam int unsigned Banks = 2;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned RingDepth = 4;
  localparam int unsigned LenW = 5;

  logic ct_release;
  logic ct_bank;
  logic [TagW-1:0] write_tag;
  logic [TagW-1:0] bank_tag_q[Banks];
  logic [LenW-1:0] bank_len_q[Banks];
  logic [TagW-1:0] ring_q[RingDepth];
  logic [1:0] ring_wr_q;
  logic [1:0] ring_rd_q;
  logic [TagW-1:0] active_tag_q;
  logic ct_start;
  logic ct_read;
  logic [TagW-1:0] issue_tag;
  logic [PosW-1:0] issue_pos;
  logic [WordW-1:0] pipe_word_q[3];
  logic [WordW-1:0] out_word_q[OutDepth];
  logic [PixelsW-1:0] ring_pixels_q[RingDepth];
  logic [FramesW-1:0] ring_frames_q[RingDepth];
  logic [PixelsW-1:0] walk_pixels_q;
  logic [FramesW-1:0] walk_frames_q;
  logic [PixelIdxW-1:0] walk_pixel_q;
  logic [FrameIdxW-1:0] walk_frame_q;
  logic out_push;
  logic out_pop;
  logic [2:0] pipe_valid_q;
  logic [2:0] out_wr_q;
  logic [2:0] out_rd_q;
  logic [2:0] out_count_q;

  assign ct_release = write && write_release;
  assign ct_bank = u_corner_turn.write_bank_q;
  assign write_tag = TagW'(write_data);
  assign ct_start = u_corner_turn.start_block;
  assign ct_read = u_corner_turn.read;
  assign issue_tag = ct_start ? ring_q[ring_rd_q] : active_tag_q;
  assign issue_pos = ct_start ? '0 : PosW'(32'(walk_frame_q) * 32'(walk_pixels_q) + 32'(walk_pixel_q));
  assign out_push = pipe_valid_q[2];
  assign out_pop = m_valid && m_ready_i;

  // reads in flight and the output queue, kept apart from the unit's own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      out_wr_q <= '0;
      out_rd_q <= '0;
      out_count_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], ct_read};
      if (out_push) begin
        out_wr_q <= (out_wr_q == 3'(OutDepth - 1)) ? '0 : out_wr_q + 1'b1;
      end
      if (out_pop) begin
        out_rd_q <= (out_rd_q == 3'(OutDepth - 1)) ? '0 : out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + 3'(out_push) - 3'(out_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q <= '0;
      ring_rd_q <= '0;
    end else begin
      if (ct_release) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (ct_start) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ct_release) begin
      bank_tag_q[ct_bank] <= write_tag;
      bank_len_q[ct_bank] <= LenW'(desc.cfg.pixels * desc.cfg.frames);
      ring_q[ring_wr_q] <= write_tag;
      ring_pixels_q[ring_wr_q] <= desc.cfg.pixels;
      ring_frames_q[ring_wr_q] <= desc.cfg.frames;
    end
    if (ct_start) begin
      active_tag_q  <= ring_q[ring_rd_q];
      walk_pixels_q <= ring_pixels_q[ring_rd_q];
      walk_frames_q <= ring_frames_q[ring_rd_q];
      walk_pixel_q  <= '0;
      walk_frame_q  <= FrameIdxW'(1);
    end else if (ct_read) begin
      if (32'(walk_frame_q) + 1 == 32'(walk_frames_q)) begin
        walk_frame_q <= '0;
        walk_pixel_q <= walk_pixel_q + 1'b1;
      end else begin
        walk_frame_q <= walk_frame_q + 1'b1;
      end
    end
    pipe_word_q[0] <= {issue_pos, issue_tag};
    pipe_word_q[1] <= pipe_word_q[0];
    pipe_word_q[2] <= pipe_word_q[1];
    if (out_push) begin
      out_word_q[out_wr_q] <= pipe_word_q[2];
    end
  end

  FormalBeatCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (m_valid == (out_count_q != '0)));
  FormalBeatWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_valid || (WordW'(m_beat.iq) == out_word_q[out_rd_q])));

  // the block read next is the oldest released, and its bank holds its tag
  logic [1:0] ring_count;
  logic [31:0] queue_count;
  logic queue_rd;

  assign ring_count = ring_wr_q - ring_rd_q;
  assign queue_count = 32'(u_corner_turn.u_queue.count_q);
  assign queue_rd = u_corner_turn.u_queue.rd_ptr_q;

  cfi_ecf_desc_t queue_entry[2];

  assign queue_entry[0] = cfi_ecf_desc_t'(u_corner_turn.u_queue.entry_q[queue_rd]);
  assign queue_entry[1] = cfi_ecf_desc_t'(u_corner_turn.u_queue.entry_q[!queue_rd]);

  FormalQueuePointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count <= 2) && (u_corner_turn.u_queue.wr_ptr_q == (queue_rd ^ queue_count[0]))));
  FormalRingCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(ring_count) == queue_count));
  FormalQueueTag0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 1) || ((bank_tag_q[queue_entry[0].bank] == ring_q[ring_rd_q])
                    && (queue_entry[0].cfg.pixels == ring_pixels_q[ring_rd_q])
                    && (queue_entry[0].cfg.frames == ring_frames_q[ring_rd_q]))));
  FormalQueueTag1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 2) || ((bank_tag_q[queue_entry[1].bank] == ring_q[ring_rd_q + 1'b1])
                    && (queue_entry[1].cfg.pixels == ring_pixels_q[ring_rd_q + 1'b1])
                    && (queue_entry[1].cfg.frames == ring_frames_q[ring_rd_q + 1'b1]))));
  FormalQueueLen0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 1) || (32'(bank_len_q[queue_entry[0].bank])
                    == 32'(queue_entry[0].cfg.pixels) * 32'(queue_entry[0].cfg.frames))));
  FormalQueueLen1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 2) || (32'(bank_len_q[queue_entry[1].bank])
                    == 32'(queue_entry[1].cfg.pixels) * 32'(queue_entry[1].cfg.frames))));
  FormalQueueShape0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 1) || ((queue_entry[0].cfg.pixels != '0)
                    && (queue_entry[0].cfg.frames >= FramesW'(2))
                    && (32'(queue_entry[0].cfg.pixels) * 32'(queue_entry[0].cfg.frames) <= 12))));
  FormalQueueShape1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((queue_count < 2) || ((queue_entry[1].cfg.pixels != '0)
                    && (queue_entry[1].cfg.frames >= FramesW'(2))
                    && (32'(queue_entry[1].cfg.pixels) * 32'(queue_entry[1].cfg.frames) <= 12))));
  FormalActiveTag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q || (bank_tag_q[u_corner_turn.read_bank_q] == active_tag_q)));

  // the reader's walk stays inside its block
  logic [31:0] walk_pixels;
  logic [31:0] walk_frames;

  assign walk_pixels = 32'(u_corner_turn.stride_q);
  assign walk_frames = 32'(u_corner_turn.frame_last_q) + 1;

  FormalWalk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q
                    || ((32'(bank_len_q[u_corner_turn.read_bank_q]) == walk_pixels * walk_frames)
                        && (32'(u_corner_turn.pixel_last_q) + 1 == walk_pixels)
                        && (32'(u_corner_turn.frame_penult_q) + 1 == 32'(u_corner_turn.frame_last_q))
                        && (u_corner_turn.frame_last_q != '0)
                        && (u_corner_turn.pixel_base_q == BankAddrW'(u_corner_turn.pixel_q))
                        && (32'(u_corner_turn.addr_q) == 32'(u_corner_turn.frame_q) * walk_pixels + 32'(u_corner_turn.pixel_q))
                        && (u_corner_turn.frame_q <= u_corner_turn.frame_last_q)
                        && (u_corner_turn.pixel_q <= u_corner_turn.pixel_last_q)
                        && (walk_pixels * walk_frames <= 12)
                        && (walk_pixels == 32'(walk_pixels_q)) && (walk_frames == 32'(walk_frames_q))
                        && (u_corner_turn.pixel_q == walk_pixel_q) && (u_corner_turn.frame_q == walk_frame_q))));

  // bank contents: a released bank holds its tag below its length, and the bank being written holds the
  // open block's tag below the ingest's write front, counting the write in the bank's port register
  logic [WordW-1:0] mem_word[Banks][BankDepth];
  logic [31:0] front;
  logic writing;

  for (genvar b = 0; b < Banks; b++) begin : gen_mem_tag
    for (genvar a = 0; a < BankDepth; a++) begin : gen_word
      assign mem_word[b][a] = WordW'(u_corner_turn.gen_bank[b].u_bank.gen_flops.mem_q[a]);
    end
  end

  assign writing = u_ingest.open_q || u_ingest.write_release_q;
  assign front   = 32'(u_ingest.addr_q) - 32'(u_ingest.write_q);

  FormalIngestBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (u_ingest.bank_q == (u_corner_turn.write_bank_q ^ u_ingest.write_release_q)));
  FormalIngestWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(writing && u_ingest.write_q)
                    || ((32'(u_ingest.write_addr_q) + 1 == 32'(u_ingest.addr_q))
                        && (WordW'(u_ingest.write_data_q) == {PosW'(u_ingest.write_addr_q), starts_q}))));
  FormalIngestFront :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.open_q
                    || ((32'(u_ingest.addr_q) <= 12) && (u_ingest.addr_q != '0) && (32'(pos_q) == 32'(u_ingest.addr_q)))));
  FormalActiveShape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((active_cfg_q.pixels >= PixelsW'(2)) && (active_cfg_q.frames >= FramesW'(2))
                    && (32'(active_cfg_q.pixels) * 32'(active_cfg_q.frames) <= 12)));
  FormalIngestShape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!writing
                    || ((u_ingest.cfg_q.frames >= FramesW'(2)) && (u_ingest.cfg_q.pixels >= PixelsW'(2))
                        && (32'(u_ingest.cfg_q.pixels) * 32'(u_ingest.cfg_q.frames) <= 12))));
  FormalIngestWalk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.open_q
                    || ((32'(u_ingest.pixel_last_q) + 1 == 32'(u_ingest.cfg_q.pixels))
                        && (32'(u_ingest.frame_last_q) + 1 == 32'(u_ingest.cfg_q.frames))
                        && (u_ingest.pixel_q <= u_ingest.pixel_last_q)
                        && (u_ingest.frame_q <= u_ingest.frame_last_q)
                        && (u_ingest.frame_due_q == (u_ingest.pixel_q == '0))
                        && (32'(u_ingest.addr_q)
                            == 32'(u_ingest.frame_q) * 32'(u_ingest.cfg_q.pixels) + 32'(u_ingest.pixel_q)))));
  FormalReleaseFront :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.write_release_q || (32'(u_ingest.addr_q) == 32'(desc.cfg.pixels) * 32'(desc.cfg.frames))));

  for (genvar b = 0; b < Banks; b++) begin : gen_bank_check
    logic port_write;
    logic [31:0] port_addr;
    logic [WordW-1:0] port_word;

    assign port_write = u_corner_turn.port_req_q[b] && u_corner_turn.port_we_q[b];
    assign port_addr  = 32'(u_corner_turn.port_addr_q[b]);
    assign port_word  = WordW'(u_corner_turn.port_wdata_q);

    for (genvar a = 0; a < BankDepth; a++) begin : gen_word_check
      logic pending;
      logic [WordW-1:0] word;

      assign pending = port_write && (port_addr == a);
      assign word = pending ? port_word : mem_word[b][a];

      FormalReleasedWord :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!u_corner_turn.readable_q[b] || (a >= 32'(bank_len_q[b])) || (word == {PosW'(a), bank_tag_q[b]})));
      FormalWrittenWord :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!(writing && (u_corner_turn.write_bank_q == 1'(b))) || (a >= front) || (word == {PosW'(a), starts_q})));
    end
  end

  // the read pipeline and the output queue carry the tags of their reads
  logic [WordW-1:0] stage0_word;
  logic [WordW-1:0] stage1_word;

  always_comb begin
    stage0_word = '0;
    stage1_word = '0;
    for (int b = 0; b < Banks; b++) begin
      if (u_corner_turn.pipe_bank_q[0] == 1'(b)) begin
        stage0_word = mem_word[b][u_corner_turn.port_addr_q[b]];
      end
      if (u_corner_turn.pipe_bank_q[1] == 1'(b)) begin
        stage1_word = WordW'(u_corner_turn.bank_rdata[b]);
      end
    end
  end

  FormalPipeValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pipe_valid_q == u_corner_turn.pipe_valid_q));
  FormalStage0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!pipe_valid_q[0]
                    || ((stage0_word == pipe_word_q[0]) && u_corner_turn.port_req_q[u_corner_turn.pipe_bank_q[0]]
                        && !u_corner_turn.port_we_q[u_corner_turn.pipe_bank_q[0]])));
  FormalStage1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pipe_valid_q[1] || (stage1_word == pipe_word_q[1])));
  FormalStage2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!pipe_valid_q[2] || (WordW'(u_corner_turn.read_data_q) == pipe_word_q[2])));
  FormalIssueInBlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!ct_read || ((32'(u_corner_turn.read_addr) < 32'(bank_len_q[u_corner_turn.read_bank]))
                                 && (32'(u_corner_turn.read_addr) == 32'(issue_pos)))));

  logic [31:0] out_count;
  logic [31:0] out_rd;

  assign out_count = 32'(u_corner_turn.u_out.count_q);
  assign out_rd = 32'(u_corner_turn.u_out.rd_ptr_q);

  FormalOutPointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((out_count <= OutDepth) && (out_count == 32'(out_count_q))
                    && (out_rd == 32'(out_rd_q)) && (u_corner_turn.u_out.wr_ptr_q == out_wr_q)
                    && (32'(out_wr_q) == (out_rd + out_count) % OutDepth)));

  // the six-entry output queue's pointers never pass its last entry
  FormalOutIndexInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((u_corner_turn.u_out.rd_ptr_q < 3'(OutDepth)) && (u_corner_turn.u_out.wr_ptr_q < 3'(OutDepth))));

  for (genvar i = 0; i < OutDepth; i++) begin : gen_out_check
    FormalOutEntry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (((i + OutDepth - out_rd) % OutDepth >= out_count)
                      || (WordW'(u_corner_turn.u_out.entry_q[i]) == out_word_q[i])));
  end
`endif

endmodule
