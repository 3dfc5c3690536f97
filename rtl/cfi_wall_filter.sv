`include "cfi_assert.svh"

module cfi_wall_filter
  import cfi_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             s_valid_i,
    output logic                             s_ready_o,
    input  cfi_sample_beat_t                 s_beat_i,
    output logic                             proj_coef_read_o,
    output logic             [CoefAddrW-1:0] proj_coef_addr_o,
    input  logic             [ CoefRowW-1:0] proj_coef_data_i,
    output logic                             sub_coef_read_o,
    output logic             [CoefAddrW-1:0] sub_coef_addr_o,
    input  logic             [ CoefRowW-1:0] sub_coef_data_i,
    output logic                             page_release_o,
    output logic                             page_release_page_o,
    output logic                             m_valid_o,
    input  logic                             m_ready_i,
    output cfi_filt_beat_t                   m_beat_o
);

  localparam int unsigned Slots = 3;
  localparam int unsigned BufferSlotW = 2;
  localparam int unsigned CtxDepth = 4;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned OutDepth = 16;
  localparam int unsigned CoefStage = CoefReadLatency;
  localparam int unsigned MultStages = 3;
  localparam int unsigned TreeStages = 3;
  localparam int unsigned LoadStage = CoefStage;
  localparam int unsigned OutStage = CoefStage + MultStages + TreeStages;

  typedef struct packed {
    logic token;
    logic group_last;
    logic [BufferSlotW-1:0] slot;
    logic [EnsW-1:0] ensemble;
    logic [OrderW-1:0] order;
    logic page;
    cfi_sample_mark_t mark;
  } ens_desc_t;

  typedef struct packed {
    ens_desc_t desc;
    logic [EnsIdxW-1:0] index;
    logic first;
    logic last;
    cfi_iq_t x;
  } proj_stage_t;

  typedef struct packed {
    logic token;
    logic group_last;
    logic first;
    logic [BufferSlotW-1:0] slot;
    logic [EnsIdxW-1:0] index;
    logic page;
    logic [OrderW-1:0] order;
    cfi_sample_mark_t mark;
  } sub_stage_t;

  function automatic logic [BufferSlotW-1:0] next_slot(logic [BufferSlotW-1:0] slot);
    return (slot == BufferSlotW'(Slots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // input buffer
  logic in_valid;
  logic in_ready;
  logic in_accept;
  cfi_sample_beat_t in_beat;

  cfi_skid #(
      .Width($bits(cfi_sample_beat_t))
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

  // group context
  logic ctx_push;
  logic ctx_pop;
  logic ctx_full;
  logic ctx_empty;
  logic [$clog2(CtxDepth+1)-1:0] ctx_count;
  cfi_ctx_t ctx_head;

  // ensemble queue between the passes
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  ens_desc_t queue_head;

  // subtraction sequencer
  logic seq_valid_q;
  ens_desc_t seq_desc_q;
  logic [EnsIdxW-1:0] seq_index_q;
  logic seq_last;
  logic seq_issue;
  logic seq_done;
  logic out_credit;

  // writer state
  logic [EnsW-1:0] group_ensemble_q;
  logic [OrderW-1:0] group_order_q;
  logic group_page_q;
  logic [BufferSlotW-1:0] write_slot_q;
  logic [EnsIdxW-1:0] write_index_q;
  cfi_sample_mark_t seen_q;
  logic [Slots-1:0] pending_q;

  logic in_token;
  logic in_group_first;
  logic [EnsW-1:0] in_ensemble;
  logic [OrderW-1:0] in_order;
  logic in_page;
  logic in_last;
  cfi_sample_mark_t in_seen;
  logic overwrite_ok;
  logic slot_free;

  assign in_token = in_beat.mark.token;
  assign in_group_first = !in_token && in_beat.mark.first_line && in_beat.mark.first_gate
                          && in_beat.mark.first_sample;
  assign in_ensemble = in_group_first ? in_beat.ctx.cfg.ensemble : group_ensemble_q;
  assign in_order = in_group_first ? in_beat.ctx.cfg.order : group_order_q;
  assign in_page = in_group_first ? in_beat.ctx.cfg.page : group_page_q;
  assign in_last = (write_index_q == EnsIdxW'(in_ensemble - 1'b1));

  // line and gate markers of the ensemble so far
  always_comb begin
    in_seen = (write_index_q == '0) ? '0 : seen_q;
    in_seen.first_line |= in_beat.mark.first_line;
    in_seen.last_line |= in_beat.mark.last_line;
    in_seen.first_gate |= in_beat.mark.first_gate;
    in_seen.last_gate |= in_beat.mark.last_gate;
  end

  // a slot still being subtracted may take the samples that the sequencer has already issued. its last
  // sample waits for the slot to drain, so a slot never holds two finished ensembles.
  assign overwrite_ok = seq_valid_q && !seq_desc_q.token && (seq_desc_q.slot == write_slot_q)
                        && (seq_index_q > write_index_q) && !in_last;
  assign slot_free = !(|(pending_q & (Slots'(1) << write_slot_q))) || overwrite_ok;

  assign in_ready = in_valid && !(ctx_full && (in_token || in_group_first)) && (in_token || slot_free);
  assign in_accept = in_valid && in_ready;
  assign ctx_push = in_accept && (in_token || in_group_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_ensemble_q <= CfgReset.ensemble;
      group_order_q <= CfgReset.order;
      group_page_q <= CfgReset.page;
      write_slot_q <= '0;
      write_index_q <= '0;
      seen_q <= '0;
    end else if (in_accept && !in_token) begin
      group_ensemble_q <= in_ensemble;
      group_order_q <= in_order;
      group_page_q <= in_page;
      seen_q <= in_seen;
      if (in_last) begin
        write_index_q <= '0;
        write_slot_q  <= next_slot(write_slot_q);
      end else begin
        write_index_q <= write_index_q + 1'b1;
      end
    end
  end

  // ensemble buffer
  localparam int unsigned BufferDepth = Slots * EnsMax;
  localparam int unsigned BufferAddrW = BufferSlotW + EnsIdxW;

  logic buffer_write_q;
  logic [BufferAddrW-1:0] buffer_write_addr_q;
  cfi_iq_t buffer_write_data_q;
  logic buffer_read;
  logic [BufferAddrW-1:0] buffer_read_addr;
  cfi_iq_t buffer_read_data;
  cfi_iq_t buffer_read_d_q;

  sub_stage_t sub_q[OutStage+1];
  logic [OutStage:0] sub_valid_q;

  // The write lands one cycle after the writer takes the sample. A sample being overwritten was issued at
  // least one cycle before, so a write never meets the read of its entry on one edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_write_q <= 1'b0;
    end else begin
      buffer_write_q <= in_accept && !in_token;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_write_addr_q <= {write_slot_q, write_index_q};
    buffer_write_data_q <= in_beat.iq;
    buffer_read_d_q <= buffer_read_data;
  end

  assign buffer_read = sub_valid_q[0] && !sub_q[0].token;
  assign buffer_read_addr = {sub_q[0].slot, sub_q[0].index};

  cfi_sram_1r1w #(
      .Depth(BufferDepth),
      .Width($bits(cfi_iq_t))
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (buffer_read),
      .read_addr_i (buffer_read_addr),
      .read_data_o (buffer_read_data),
      .write_i     (buffer_write_q),
      .write_addr_i(buffer_write_addr_q),
      .write_data_i(buffer_write_data_q),
      .write_mask_i('1)
  );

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
      .count_o    (ctx_count)
  );

  // projection pipeline up to the coefficient data
  logic [CoefStage:0] proj_valid_q;
  proj_stage_t proj_q[CoefStage+1];
  proj_stage_t proj_entry;

  always_comb begin
    proj_entry.desc.token = in_token;
    proj_entry.desc.group_last = !in_token && in_last && in_seen.last_line && in_seen.last_gate;
    proj_entry.desc.slot = write_slot_q;
    proj_entry.desc.ensemble = in_ensemble;
    proj_entry.desc.order = in_order;
    proj_entry.desc.page = in_token ? in_beat.ctx.cfg.page : in_page;
    proj_entry.desc.mark = in_token ? in_beat.mark : in_seen;
    proj_entry.index = write_index_q;
    proj_entry.first = (write_index_q == '0);
    proj_entry.last = in_last;
    proj_entry.x = in_beat.iq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proj_valid_q <= '0;
    end else begin
      proj_valid_q <= {proj_valid_q[CoefStage-1:0], in_accept};
    end
  end

  always_ff @(posedge clk_i) begin
    proj_q[0] <= proj_entry;
    for (int stage = 1; stage <= CoefStage; stage++) begin
      proj_q[stage] <= proj_q[stage-1];
    end
  end

  assign proj_coef_read_o = proj_valid_q[0] && !proj_q[0].desc.token;
  assign proj_coef_addr_o = {proj_q[0].desc.page, proj_q[0].index};

  // projection datapath
  logic proj_done;
  logic [BufferSlotW-1:0] proj_done_slot;
  logic [BasisMax-1:0][ProjW-1:0] proj_c_i;
  logic [BasisMax-1:0][ProjW-1:0] proj_c_q;

  cfi_wf_proj #(
      .BufferSlotW(BufferSlotW)
  ) u_proj (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (proj_valid_q[CoefStage] && !proj_q[CoefStage].desc.token),
      .first_i    (proj_q[CoefStage].first),
      .last_i     (proj_q[CoefStage].last),
      .slot_i     (proj_q[CoefStage].desc.slot),
      .order_i    (proj_q[CoefStage].desc.order),
      .x_i        (proj_q[CoefStage].x),
      .coef_i     (proj_coef_data_i),
      .done_o     (proj_done),
      .done_slot_o(proj_done_slot),
      .c_i_o      (proj_c_i),
      .c_q_o      (proj_c_q)
  );

  // the sequencer takes an ensemble as soon as its last sample has its coefficient data, because the
  // projection then finishes exactly in time for the first subtraction product.
  assign queue_push = proj_valid_q[CoefStage] && (proj_q[CoefStage].desc.token || proj_q[CoefStage].last);

  cfi_fifo #(
      .Width($bits(ens_desc_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (queue_push),
      .push_data_i(proj_q[CoefStage].desc),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // coefficients per slot
  logic [BasisMax-1:0][ProjW-1:0] c_store_i_q[Slots];
  logic [BasisMax-1:0][ProjW-1:0] c_store_q_q[Slots];
  logic [Slots-1:0] c_ready_q;
  logic [BasisMax-1:0][ProjW-1:0] c_slot_i;
  logic [BasisMax-1:0][ProjW-1:0] c_slot_q;
  logic [BasisMax-1:0][ProjW-1:0] c_i_q;
  logic [BasisMax-1:0][ProjW-1:0] c_q_q;
  logic c_load;

  assign c_load = sub_valid_q[LoadStage] && !sub_q[LoadStage].token && sub_q[LoadStage].first;

  always_ff @(posedge clk_i) begin
    if (proj_done) begin
      c_store_i_q[proj_done_slot] <= proj_c_i;
      c_store_q_q[proj_done_slot] <= proj_c_q;
    end
    if (c_load) begin
      c_i_q <= c_slot_i;
      c_q_q <= c_slot_q;
    end
  end

  always_comb begin
    c_slot_i = c_store_i_q[0];
    c_slot_q = c_store_q_q[0];
    for (int slot = 1; slot < Slots; slot++) begin
      if (sub_q[LoadStage].slot == BufferSlotW'(slot)) begin
        c_slot_i = c_store_i_q[slot];
        c_slot_q = c_store_q_q[slot];
      end
    end
  end

  // subtraction sequencer
  sub_stage_t sub_entry;

  assign seq_last  = seq_desc_q.token || (seq_index_q == EnsIdxW'(seq_desc_q.ensemble - 1'b1));
  assign seq_issue = seq_valid_q && out_credit;
  assign seq_done  = seq_issue && seq_last;
  assign queue_pop = !queue_empty && (!seq_valid_q || seq_done);

  always_comb begin
    sub_entry.token = seq_desc_q.token;
    sub_entry.group_last = seq_desc_q.group_last && seq_last;
    sub_entry.first = (seq_index_q == '0);
    sub_entry.slot = seq_desc_q.slot;
    sub_entry.index = seq_index_q;
    sub_entry.page = seq_desc_q.page;
    sub_entry.order = seq_desc_q.order;
    sub_entry.mark = seq_desc_q.mark;
    if (!seq_desc_q.token) begin
      sub_entry.mark.first_sample = (seq_index_q == '0);
      sub_entry.mark.last_sample  = seq_last;
    end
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
        if (in_accept && !in_token && in_last && write_slot_q == BufferSlotW'(slot)) begin
          pending_q[slot] <= 1'b1;
        end else if (seq_done && !seq_desc_q.token && seq_desc_q.slot == BufferSlotW'(slot)) begin
          pending_q[slot] <= 1'b0;
        end
        if (proj_done && proj_done_slot == BufferSlotW'(slot)) begin
          c_ready_q[slot] <= 1'b1;
        end else if (c_load && sub_q[LoadStage].slot == BufferSlotW'(slot)) begin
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

  assign sub_coef_read_o = sub_valid_q[0] && !sub_q[0].token;
  assign sub_coef_addr_o = {sub_q[0].page, sub_q[0].index};

  logic [BasisMax-1:0] basis_used;
  cfi_filt_t sub_y;

  always_comb begin
    for (int k = 0; k < BasisMax; k++) begin
      basis_used[k] = (k <= int'(sub_q[CoefStage].order));
    end
  end

  cfi_wf_sub u_sub_i (
      .clk_i (clk_i),
      .c_i   (c_i_q),
      .coef_i(sub_coef_data_i),
      .use_i (basis_used),
      .x_i   (buffer_read_d_q.i),
      .y_o   (sub_y.i)
  );

  cfi_wf_sub u_sub_q (
      .clk_i (clk_i),
      .c_i   (c_q_q),
      .coef_i(sub_coef_data_i),
      .use_i (basis_used),
      .x_i   (buffer_read_d_q.q),
      .y_o   (sub_y.q)
  );

  // a page is free once the last coefficient read of its group has returned
  logic page_release_q;
  logic page_release_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_release_q <= 1'b0;
      page_release_page_q <= 1'b0;
    end else begin
      page_release_q <= sub_valid_q[CoefStage] && (sub_q[CoefStage].token || sub_q[CoefStage].group_last);
      page_release_page_q <= sub_q[CoefStage].page;
    end
  end

  assign page_release_o = page_release_q;
  assign page_release_page_o = page_release_page_q;

  // output queue, sized for every beat in flight
  logic [$bits(cfi_filt_beat_t)-1:0] out_beat;

  cfi_out_stage #(
      .MarkW($bits(cfi_sample_mark_t)),
      .DataW($bits(cfi_filt_t)),
      .Depth(OutDepth)
  ) u_out_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reserve_i     (seq_issue),
      .credit_o      (out_credit),
      .push_i        (sub_valid_q[OutStage]),
      .push_mark_i   (sub_q[OutStage].mark),
      .push_release_i(sub_q[OutStage].token || sub_q[OutStage].group_last),
      .push_data_i   (sub_q[OutStage].token ? '0 : sub_y),
      .ctx_valid_i   (!ctx_empty),
      .ctx_i         (ctx_head),
      .ctx_pop_o     (ctx_pop),
      .m_valid_o     (m_valid_o),
      .m_ready_i     (m_ready_i),
      .m_beat_o      (out_beat)
  );

  assign m_beat_o = cfi_filt_beat_t'(out_beat);

  // handshakes
  `CFI_ASSERT_KNOWN(FilterOutValidKnown, m_valid_o)
  `CFI_ASSERT_KNOWN(FilterReleaseKnown, page_release_o)
  `CFI_ASSERT_HANDSHAKE(FilterIn, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(FilterOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(FilterOutKnown, m_valid_o |-> !$isunknown(m_beat_o.mark))

  // framing of the incoming ensembles
  `CFI_ASSERT(FilterFirstSample,
              in_accept && !in_token |-> in_beat.mark.first_sample == (write_index_q == '0))
  `CFI_ASSERT(FilterLastSample, in_accept && !in_token |-> in_beat.mark.last_sample == in_last)
  `CFI_ASSERT(FilterTokenAligned, in_accept && in_token |-> write_index_q == '0)
  `CFI_ASSERT(
      FilterEnsembleLegal,
      in_accept && in_group_first |-> in_ensemble >= EnsW'(EnsMin) && in_ensemble <= EnsW'(EnsMax))

  // buffer, coefficient and queue invariants
  `CFI_ASSERT(FilterPendingDisjoint,
              !(in_accept && !in_token && in_last && pending_q[write_slot_q]))
  `CFI_ASSERT(FilterSlotRange, write_slot_q < BufferSlotW'(Slots))
  `CFI_ASSERT(FilterBufferNoCollision,
              !(buffer_write_q && buffer_read && buffer_write_addr_q == buffer_read_addr))
  `CFI_ASSERT(FilterCoefReady, c_load |-> c_ready_q[sub_q[LoadStage].slot])
  `CFI_ASSERT(FilterCoefNotOverwritten, proj_done |-> !c_ready_q[proj_done_slot])
  `CFI_ASSERT(FilterSequencedPending, seq_issue && !seq_desc_q.token |-> pending_q[seq_desc_q.slot])
  `CFI_ASSERT(FilterCtxBound, ctx_count <= $bits(ctx_count)'(CtxDepth))
  `CFI_ASSERT(FilterQueueBound, queue_push |-> !queue_full)
  `CFI_ASSERT(FilterQueueCount, queue_count <= $bits(queue_count)'(QueueDepth))

  // cases worth reaching
  `CFI_COVER(FilterOverwriteDuringRead, in_accept && !in_token && overwrite_ok)
  `CFI_COVER(FilterSlotWait, in_valid && !in_token && !slot_free)
  `CFI_COVER(FilterContextWait, in_valid && ctx_full && (in_token || in_group_first))
  `CFI_COVER(FilterCreditWait, seq_valid_q && !out_credit)
  `CFI_COVER(FilterTokenAfterToken, queue_pop && queue_head.token && seq_desc_q.token && seq_done)
  `CFI_COVER(
      FilterEnsembleChange,
      queue_pop && seq_valid_q && !seq_desc_q.token && !queue_head.token && queue_head.ensemble != seq_desc_q.ensemble)
  `CFI_COVER(FilterBackToBack, seq_done && queue_pop)
  `CFI_COVER(FilterBothPassesRead, proj_coef_read_o && sub_coef_read_o)

`ifndef SYNTHESIS
  // every sample is read exactly once by the subtraction pass before it is overwritten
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
`endif

endmodule
