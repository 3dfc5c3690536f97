module cfi_ct_formal
  import cfi_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       s_axis_tvalid_i,
    input logic [1:0] s_axis_tuser_i,
    input logic       enable_i,
    input logic       commit_request_i,
    input logic [2:0] shape_sel_i,
    input logic [1:0] groups_sel_i,
    input logic       m_ready_i
);

  localparam int unsigned BankDepth = 8;
  localparam int unsigned TagW = 3;
  localparam int unsigned Shapes = 8;
  localparam logic [EnsW-1:0] ShapeEnsemble[Shapes] = '{2, 2, 4, 3, 3, 2, 4, 4};
  localparam logic [GateW-1:0] ShapeGates[Shapes] = '{2, 1, 1, 2, 1, 2, 2, 1};
  localparam logic [BeamW-1:0] ShapeBeams[Shapes] = '{1, 2, 1, 1, 2, 2, 1, 2};

  logic init_q = 1'b1;

  cfi_cfg_t active_cfg_q;
  cfi_cfg_t pending_cfg;
  logic pending_q;
  logic commit_apply;

  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic write;
  logic [BankAddrW-1:0] write_addr;
  cfi_iq_t write_data;
  logic write_release;
  logic write_ready;
  logic write_ready_swap;
  logic desc_valid;
  logic desc_ready;
  cfi_ctx_t desc_ctx;
  logic [GroupW-1:0] desc_firing_len;
  logic m_valid;
  cfi_sample_beat_t m_beat;

  logic [TagW-1:0] released_q;
  logic [TagW-1:0] read_groups_q;
  logic [TagW-1:0] beat_tag;
  logic beat_first;
  logic [TagW-1:0] expected_tag;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only, every later reset reaches the same state with other memory contents
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // configuration offered for the next commit, E x G x B of 4 to 8 samples
  always_comb begin
    pending_cfg = CfgReset;
    pending_cfg.page = 1'b0;
    pending_cfg.groups = SlotW'(groups_sel_i);
    pending_cfg.ensemble = ShapeEnsemble[shape_sel_i];
    pending_cfg.gates = ShapeGates[shape_sel_i];
    pending_cfg.beams = ShapeBeams[shape_sel_i];
  end

  always_comb begin
    assume (groups_sel_i != 2'd0);
  end


  // control: a pending commit applies at once while disabled, else at the ingest's request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= CfgReset;
      pending_q <= 1'b1;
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

  // the reset set does not fit the small bank, so a commit is pending out of reset and the block is
  // held disabled until it has applied
  always_comb begin
    if (rst_ni && (active_cfg_q.gates == CfgReset.gates)) begin
      assume (!enable_i);
    end
  end

  // every sample carries the index that its group has if it completes well-formed
  assign s_axis_tdata = 32'(released_q + TagW'(write_release));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
      read_groups_q <= '0;
    end else begin
      released_q <= released_q + TagW'(write_release);
      if (m_valid && m_ready_i && !m_beat.mark.token && beat_first) begin
        read_groups_q <= read_groups_q + 1'b1;
      end
    end
  end

  cfi_ingest u_ingest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_tvalid_i   (s_axis_tvalid_i),
      .s_axis_tready_o   (s_axis_tready),
      .s_axis_tdata_i    (s_axis_tdata),
      .s_axis_tuser_i    (s_axis_tuser_i),
      .enable_i          (enable_i),
      .active_cfg_i      (active_cfg_q),
      .pending_cfg_i     (pending_cfg),
      .commit_pending_i  (pending_q),
      .commit_apply_o    (commit_apply),
      .frame_active_o    (),
      .group_accepted_o  (),
      .group_dropped_o   (),
      .beat_discarded_o  (),
      .page_hold_o       (),
      .page_hold_page_o  (),
      .write_o           (write),
      .write_addr_o      (write_addr),
      .write_data_o      (write_data),
      .write_release_o   (write_release),
      .write_ready_i     (write_ready),
      .write_ready_swap_i(write_ready_swap),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready),
      .desc_ctx_o        (desc_ctx),
      .desc_firing_len_o (desc_firing_len)
  );

  cfi_corner_turn #(
      .BankDepth(BankDepth)
  ) u_corner_turn (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write),
      .write_addr_i      (write_addr),
      .write_data_i      (write_data),
      .write_release_i   (write_release),
      .write_ready_o     (write_ready),
      .write_ready_swap_o(write_ready_swap),
      .desc_valid_i      (desc_valid),
      .desc_ready_o      (desc_ready),
      .desc_ctx_i        (desc_ctx),
      .desc_firing_len_i (desc_firing_len),
      .m_valid_o         (m_valid),
      .m_ready_i         (m_ready_i),
      .m_beat_o          (m_beat)
  );

  FormalAddrInBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!write || (32'(write_addr) < BankDepth)));

`ifdef CFI_FORMAL_DATA
  // write ordering seen in the data: every sample of the k-th group read carries tag k
  assign beat_tag = TagW'(m_beat.iq);
  assign beat_first = m_beat.mark.first_line && m_beat.mark.first_gate && m_beat.mark.first_sample;
  assign expected_tag = beat_first ? read_groups_q : read_groups_q - 1'b1;

  FormalGroupData :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_valid || m_beat.mark.token || (beat_tag == expected_tag)));
  FormalNoGroupUnreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q - read_groups_q <= TagW'(4)));

  // invariants that close the induction, over the corner turn and ingest state
  localparam int unsigned OutDepth = 6;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SizeW = 4;

  typedef struct packed {
    cfi_ctx_t ctx;
    logic [GroupW-1:0] firing_len;
    logic bank;
  } queue_entry_t;

  function automatic logic [31:0] size_of(cfi_cfg_t cfg);
    return 32'(cfg.ensemble) * 32'(cfg.gates) * 32'(cfg.beams);
  endfunction

  function automatic logic shape_ok(logic [31:0] ensemble, logic [31:0] gates, logic [31:0] beams);
    logic found;
    found = 1'b0;
    for (int k = 0; k < Shapes; k++) begin
      if ((ensemble == 32'(ShapeEnsemble[k])) && (gates == 32'(ShapeGates[k]))
          && (beams == 32'(ShapeBeams[k]))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic cfg_ok(cfi_cfg_t cfg);
    return shape_ok(32'(cfg.ensemble), 32'(cfg.gates), 32'(cfg.beams));
  endfunction

  FormalOutPointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((32'(u_corner_turn.u_out.rd_ptr_q) < OutDepth)
                    && (32'(u_corner_turn.out_count) <= OutDepth)
                    && (32'(u_corner_turn.u_out.wr_ptr_q)
                        == (32'(u_corner_turn.u_out.rd_ptr_q) + 32'(u_corner_turn.out_count))
                           % OutDepth)));
  FormalQueuePointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((32'(u_corner_turn.queue_count) <= QueueDepth)
                    && (u_corner_turn.u_queue.wr_ptr_q
                        == 2'(u_corner_turn.u_queue.rd_ptr_q + 2'(u_corner_turn.queue_count)))));
  FormalQueueBanks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (u_corner_turn.queue_banks_ok
                    && (u_corner_turn.queue_goods
                        == u_corner_turn.released_q - u_corner_turn.started_q)));
  FormalQueueLengths :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_corner_turn.queue_lengths_ok));
  FormalReadSeq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q
                    || (u_corner_turn.bank_seq_q[u_corner_turn.read_bank_q]
                        == u_corner_turn.started_q - 1'b1)));
  FormalReaderStrides :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q
                    || ((32'(u_corner_turn.firing_penult_q) + 1 == 32'(u_corner_turn.firing_last_q))
                        && (32'(u_corner_turn.gate_stride_q) == 32'(u_corner_turn.beam_last_q) + 1)
                        && (32'(u_corner_turn.firing_stride_q)
                            == (32'(u_corner_turn.gate_last_q) + 1)
                               * (32'(u_corner_turn.beam_last_q) + 1)))));
  FormalReaderWalk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q
                    || (((u_corner_turn.firing_q != '0) || (u_corner_turn.gate_q != '0)
                         || (u_corner_turn.beam_q != '0))
                        && (u_corner_turn.firing_q <= u_corner_turn.firing_last_q)
                        && (u_corner_turn.gate_q <= u_corner_turn.gate_last_q)
                        && (u_corner_turn.beam_q <= u_corner_turn.beam_last_q)
                        && (32'(u_corner_turn.beam_base_q) == 32'(u_corner_turn.beam_q))
                        && (32'(u_corner_turn.gate_base_q)
                            == 32'(u_corner_turn.beam_base_q)
                               + 32'(u_corner_turn.gate_q) * 32'(u_corner_turn.gate_stride_q))
                        && (32'(u_corner_turn.addr_q)
                            == 32'(u_corner_turn.gate_base_q)
                               + 32'(u_corner_turn.firing_q)
                                 * 32'(u_corner_turn.firing_stride_q)))));
  FormalFlightFirsts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((u_corner_turn.flight_firsts <= 4'd2)
                    && ((u_corner_turn.flight_firsts < 4'd2)
                        || (u_corner_turn.flight_between >= 4'd3))));
  FormalFlightActive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.active_q
                    || ((u_corner_turn.flight_firsts == '0)
                        ? (32'(u_corner_turn.flight_beats) < u_corner_turn.reader_issued)
                        : (32'(u_corner_turn.flight_after) + 1 == u_corner_turn.reader_issued))));
  FormalFlightIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (u_corner_turn.active_q || (u_corner_turn.flight_firsts == '0)
                    || (u_corner_turn.flight_after >= 4'd3)));
  FormalIngestFrameLimits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((32'(u_ingest.firing_last_q) + 1 == 32'(u_ingest.cfg_q.ensemble))
                    && (32'(u_ingest.gate_last_q) + 1 == 32'(u_ingest.cfg_q.gates))
                    && (32'(u_ingest.beam_last_q) + 1 == 32'(u_ingest.cfg_q.beams))));
  FormalIngestFillLimit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.in_group_q || (32'(u_ingest.addr_q) < size_of(
      u_ingest.cfg_q
  ))));
  FormalIngestReleaseFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.write_release_q || (u_ingest.addr_q == BankAddrW'(size_of(
      u_ingest.cfg_q
  )))));
  FormalIngestGroupInFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.in_group_q || u_ingest.frame_open_q));
  FormalIngestPosition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.in_group_q
                    || ((u_ingest.beam_q <= u_ingest.beam_last_q)
                        && (u_ingest.gate_q <= u_ingest.gate_last_q)
                        && (u_ingest.firing_q <= u_ingest.firing_last_q)
                        && (u_ingest.firing_due_q
                            == ((u_ingest.beam_q == '0) && (u_ingest.gate_q == '0)))
                        && (32'(u_ingest.addr_q)
                            == (32'(u_ingest.firing_q) * 32'(u_ingest.cfg_q.gates)
                                + 32'(u_ingest.gate_q))
                               * 32'(u_ingest.cfg_q.beams) + 32'(u_ingest.beam_q)))));

  // harness state: the offered configuration, the size each bank was released with, and the age
  // of the frame configuration in the ingest's firing-length pipeline
  cfi_cfg_t active_rebuilt;
  logic [SizeW-1:0] bank_size_q[2];
  logic cfg_new1_q;
  logic cfg_new2_q;

  always_comb begin
    active_rebuilt = CfgReset;
    active_rebuilt.page = 1'b0;
    active_rebuilt.groups = active_cfg_q.groups;
    active_rebuilt.ensemble = active_cfg_q.ensemble;
    active_rebuilt.gates = active_cfg_q.gates;
    active_rebuilt.beams = active_cfg_q.beams;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_size_q <= '{default: '0};
      cfg_new1_q  <= 1'b0;
      cfg_new2_q  <= 1'b0;
    end else begin
      if (write_release) begin
        bank_size_q[u_corner_turn.write_bank_q] <= SizeW'(size_of(u_ingest.cfg_q));
      end
      cfg_new1_q <= u_ingest.opens_frame;
      cfg_new2_q <= cfg_new1_q;
    end
  end

  FormalActiveSet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((active_cfg_q == CfgReset)
                    || ((active_cfg_q == active_rebuilt) && (active_cfg_q.groups != '0)
                        && (active_cfg_q.groups <= SlotW'(3)) && cfg_ok(
      active_cfg_q
  ))));
  FormalFrameShape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_ingest.frame_open_q || cfg_ok(
      u_ingest.cfg_q
  )));
  FormalLengthParts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.frame_open_q || cfg_new1_q
                    || (32'(u_ingest.part_low_q) + 32'(u_ingest.part_mid_q)
                        + 32'(u_ingest.part_high_q)
                        == 32'(u_ingest.cfg_q.gates) * 32'(u_ingest.cfg_q.beams))));
  FormalLength :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.frame_open_q || cfg_new1_q || cfg_new2_q
                    || (32'(u_ingest.firing_len_q)
                        == 32'(u_ingest.cfg_q.gates) * 32'(u_ingest.cfg_q.beams))));
  FormalLengthFresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((!cfg_new1_q || (u_ingest.in_group_q && (u_ingest.addr_q == BankAddrW'(1))))
                    && (!cfg_new2_q || (u_ingest.addr_q <= BankAddrW'(2)))));
  FormalDescShape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.desc_valid_q || u_ingest.desc_ctx_q.dropped
                    || (cfg_ok(
      u_ingest.desc_ctx_q.cfg
  ) && (32'(u_ingest.desc_firing_len_q) ==
        32'(u_ingest.desc_ctx_q.cfg.gates) * 32'(u_ingest.desc_ctx_q.cfg.beams)) && (size_of(
      u_ingest.desc_ctx_q.cfg
  ) == size_of(
      u_ingest.cfg_q
  )))));

  logic queue_shapes_ok;
  queue_entry_t queue_entry;

  always_comb begin
    queue_shapes_ok = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      queue_entry = u_corner_turn.u_queue.entry_q[2'(u_corner_turn.u_queue.rd_ptr_q+2'(i))];
      if ((32'(i) < 32'(u_corner_turn.queue_count)) && !queue_entry.ctx.dropped && (!cfg_ok(
              queue_entry.ctx.cfg
          ) || (size_of(
              queue_entry.ctx.cfg
          ) != 32'(bank_size_q[queue_entry.bank])))) begin
        queue_shapes_ok = 1'b0;
      end
    end
  end

  FormalQueueShapes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_shapes_ok));
  FormalReaderSize :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_corner_turn.active_q || (shape_ok(
      32'(u_corner_turn.firing_last_q) + 1,
      32'(u_corner_turn.gate_last_q) + 1,
      32'(u_corner_turn.beam_last_q) + 1
  ) && ((32'(u_corner_turn.firing_last_q) + 1) * (32'(u_corner_turn.gate_last_q) + 1) *
        (32'(u_corner_turn.beam_last_q) + 1) == 32'(bank_size_q[u_corner_turn.read_bank_q])))));

  // tags: a bank holds the tag of the group released into it, the writer's bank the tag of
  // the group being written, and every read in flight the index of its group among those begun
  logic [TagW-1:0] bank_tag[2];
  logic [TagW-1:0] mem_tag[2][BankDepth];
  logic [TagW-1:0] stage_expected[3];
  logic [TagW-1:0] firsts_out;
  logic [TagW-1:0] firsts_all;
  logic out_tags_ok;
  logic [TagW-1:0] out_tag;
  cfi_sample_mark_t out_mark;

  for (genvar b = 0; b < 2; b++) begin : gen_bank_tag
    assign bank_tag[b] = u_corner_turn.readable_q[b] ? TagW'(u_corner_turn.bank_seq_q[b])
                                                     : released_q;
    for (genvar a = 0; a < BankDepth; a++) begin : gen_word
      assign mem_tag[b][a] = TagW'(u_corner_turn.gen_bank[b].u_bank.gen_flops.mem_q[a]);
    end
  end

  always_comb begin
    firsts_out  = '0;
    out_tags_ok = 1'b1;
    for (int i = 0; i < OutDepth; i++) begin
      out_mark = u_corner_turn.u_out.entry_q[(32'(u_corner_turn.u_out.rd_ptr_q)+i)%OutDepth][
          $bits(cfi_iq_t)+:$bits(cfi_sample_mark_t)];
      out_tag = TagW'(u_corner_turn.u_out.entry_q[(32'(u_corner_turn.u_out.rd_ptr_q)+i)%OutDepth]);
      if ((32'(i) < 32'(u_corner_turn.out_count)) && !out_mark.token) begin
        if (out_mark.first_line && out_mark.first_gate && out_mark.first_sample) begin
          firsts_out = firsts_out + 1'b1;
        end
        if (out_tag != read_groups_q + firsts_out - 1'b1) begin
          out_tags_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    firsts_all = firsts_out;
    for (int j = 2; j >= 0; j--) begin
      if (u_corner_turn.pipe_valid_q[j] && !u_corner_turn.pipe_mark_q[j].token
          && u_corner_turn.pipe_mark_q[j].first_line && u_corner_turn.pipe_mark_q[j].first_gate
          && u_corner_turn.pipe_mark_q[j].first_sample) begin
        firsts_all = firsts_all + 1'b1;
      end
      stage_expected[j] = read_groups_q + firsts_all - 1'b1;
    end
  end

  FormalTagReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (TagW'(u_corner_turn.released_q) == released_q));
  FormalTagStarted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (TagW'(u_corner_turn.started_q) == read_groups_q + firsts_all));
  FormalTagOutQueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_tags_ok));
  FormalTagDataStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.pipe_valid_q[2] || u_corner_turn.pipe_mark_q[2].token
                    || (TagW'(u_corner_turn.read_data_q) == stage_expected[2])));
  FormalTagMacroStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.pipe_valid_q[1] || u_corner_turn.pipe_mark_q[1].token
                    || (TagW'(u_corner_turn.bank_rdata[u_corner_turn.pipe_bank_q[1]])
                        == stage_expected[1])));
  FormalTagPortStage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_corner_turn.pipe_valid_q[0] || u_corner_turn.pipe_mark_q[0].token
                    || (mem_tag[u_corner_turn.pipe_bank_q[0]]
                               [u_corner_turn.port_addr_q[u_corner_turn.pipe_bank_q[0]]]
                        == stage_expected[0])));
  FormalTagWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!u_ingest.write_q || (TagW'(u_ingest.write_data_q) == released_q)));
  FormalTagPortWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((!u_corner_turn.port_we_q[0]
                     || (TagW'(u_corner_turn.port_wdata_q) == bank_tag[0]))
                    && (!u_corner_turn.port_we_q[1]
                        || (TagW'(u_corner_turn.port_wdata_q) == bank_tag[1]))));

  for (genvar b = 0; b < 2; b++) begin : gen_bank_check
    for (genvar a = 0; a < BankDepth; a++) begin : gen_word_check
      logic in_port;
      logic in_write;
      logic filling;

      assign in_port = u_corner_turn.port_we_q[b] && (32'(u_corner_turn.port_addr_q[b]) == a);
      assign in_write = u_ingest.write_q && (u_corner_turn.write_bank_q == 1'(b))
                        && (32'(u_ingest.write_addr_q) == a);
      assign filling = (u_ingest.in_group_q || u_ingest.write_release_q)
                       && (u_corner_turn.write_bank_q == 1'(b)) && (a < 32'(u_ingest.addr_q));

      FormalTagReadable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!u_corner_turn.readable_q[b] || in_port || (a >= 32'(bank_size_q[b]))
                        || (mem_tag[b][a] == TagW'(u_corner_turn.bank_seq_q[b]))));
      FormalTagFilled :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!filling || in_port || in_write || (mem_tag[b][a] == released_q)));
    end
  end
`else
  assign beat_tag = '0;
  assign beat_first = 1'b0;
  assign expected_tag = '0;
`endif

endmodule
