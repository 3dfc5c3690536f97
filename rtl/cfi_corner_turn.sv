`include "cfi_assert.svh"

module cfi_corner_turn
  import cfi_pkg::*;
#(
    parameter int unsigned BankDepth = GroupMax,
    localparam int unsigned AddrW = $clog2(BankDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // writes from the ingest
    input  logic                    write_i,
    input  logic    [BankAddrW-1:0] write_addr_i,
    input  cfi_iq_t                 write_data_i,
    input  logic                    write_release_i,
    output logic                    write_ready_o,
    output logic                    write_ready_swap_o,

    // group descriptors
    input  logic                  desc_valid_i,
    output logic                  desc_ready_o,
    input  cfi_ctx_t              desc_ctx_i,
    input  logic     [GroupW-1:0] desc_firing_len_i,

    // slow-time samples
    output logic             m_valid_o,
    input  logic             m_ready_i,
    output cfi_sample_beat_t m_beat_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned OutDepth = 6;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned CtxDepth = 5;
  localparam int unsigned CtxCountW = $clog2(CtxDepth + 1);
  localparam int unsigned SampleBits = $bits(cfi_iq_t);

  typedef struct packed {
    cfi_ctx_t ctx;
    logic [GroupW-1:0] firing_len;
    logic bank;
  } queue_entry_t;

  typedef struct packed {
    cfi_sample_mark_t mark;
    cfi_iq_t iq;
  } out_entry_t;

  // bank ownership
  logic [Banks-1:0] readable_q;
  logic write_bank_q;
  logic write_release;
  logic reader_release;
  logic [Banks-1:0] release_now;
  logic [Banks-1:0] release_next;
  logic [Banks-1:0] free_soon;
  logic next_write_bank;

  // descriptor queue
  queue_entry_t queue_push;
  queue_entry_t queue_head;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [QueueCountW-1:0] queue_count;

  // reader
  logic active_q;
  logic read_bank_q;
  logic [EnsIdxW-1:0] firing_q;
  logic [EnsIdxW-1:0] firing_last_q;
  logic [EnsIdxW-1:0] firing_penult_q;
  logic [GateIdxW-1:0] gate_q;
  logic [GateIdxW-1:0] gate_last_q;
  logic [BeamIdxW-1:0] beam_q;
  logic [BeamIdxW-1:0] beam_last_q;
  logic [BankAddrW-1:0] addr_q;
  logic [BankAddrW-1:0] gate_base_q;
  logic [BankAddrW-1:0] beam_base_q;
  logic [BankAddrW-1:0] firing_stride_q;
  logic [BankAddrW-1:0] gate_stride_q;
  logic [CreditW-1:0] credit_q;

  logic credit_ok;
  logic ctx_ok;
  logic start_token;
  logic start_group;
  logic read_next;
  logic issue;
  logic read;
  logic read_bank;
  logic [BankAddrW-1:0] read_addr;
  logic firing_end;
  logic gate_end;
  logic beam_end;
  logic at_last;
  logic at_second_last;
  cfi_sample_mark_t issue_mark;

  // bank ports
  logic [Banks-1:0] port_req_q;
  logic [Banks-1:0] port_we_q;
  logic [AddrW-1:0] port_addr_q[Banks];
  logic [SampleBits-1:0] port_wdata_q;
  logic [SampleBits-1:0] bank_rdata[Banks];

  // read pipeline
  logic [2:0] pipe_valid_q;
  cfi_sample_mark_t pipe_mark_q[3];
  logic [1:0] pipe_bank_q;
  cfi_iq_t read_data_q;

  // output
  out_entry_t out_push;
  out_entry_t out_head;
  logic out_empty;
  logic out_full;
  logic [CreditW-1:0] out_count;
  logic out_pop;
  logic head_has_ctx;
  cfi_ctx_t ctx_head;
  logic ctx_push;
  logic ctx_pop;
  logic ctx_empty;
  logic ctx_full;
  logic [CtxCountW-1:0] ctx_count;

  // descriptor queue, tagged with the bank being released
  assign queue_push = '{ctx: desc_ctx_i, firing_len: desc_firing_len_i, bank: write_bank_q};
  assign desc_ready_o = (QueueCountW'(queue_count) + QueueCountW'(desc_valid_i))
                        <= QueueCountW'(QueueDepth - 2);

  cfi_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (desc_valid_i),
      .push_data_i(queue_push),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // reader issue
  assign credit_ok = credit_q < CreditW'(OutDepth);
  assign ctx_ok = ctx_count < CtxCountW'(CtxDepth);
  assign start_token = !active_q && !queue_empty && queue_head.ctx.dropped && credit_ok && ctx_ok;
  assign start_group = !active_q && !queue_empty && !queue_head.ctx.dropped
                       && readable_q[queue_head.bank] && credit_ok && ctx_ok;
  assign read_next = active_q && credit_ok;
  assign queue_pop = start_token || start_group;
  assign read = start_group || read_next;
  assign issue = read || start_token;
  assign read_bank = start_group ? queue_head.bank : read_bank_q;
  assign read_addr = start_group ? '0 : addr_q;

  assign firing_end = (firing_q == firing_last_q);
  assign gate_end = (gate_q == gate_last_q);
  assign beam_end = (beam_q == beam_last_q);
  assign at_last = firing_end && gate_end && beam_end;
  assign at_second_last = (firing_q == firing_penult_q) && gate_end && beam_end;

  // markers of the issued beat
  always_comb begin
    issue_mark = '0;
    if (start_token) begin
      issue_mark.token = 1'b1;
    end else if (start_group) begin
      issue_mark.first_line = 1'b1;
      issue_mark.first_gate = 1'b1;
      issue_mark.first_sample = 1'b1;
      issue_mark.last_line = (queue_head.ctx.cfg.beams == BeamW'(1));
    end else begin
      issue_mark.first_line = (beam_q == '0);
      issue_mark.last_line = beam_end;
      issue_mark.first_gate = (gate_q == '0);
      issue_mark.last_gate = gate_end;
      issue_mark.first_sample = (firing_q == '0);
      issue_mark.last_sample = firing_end;
    end
  end

  // address walk: firing inner, gate middle, beam outer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_bank_q <= 1'b0;
      firing_q <= '0;
      firing_last_q <= '0;
      firing_penult_q <= '0;
      gate_q <= '0;
      gate_last_q <= '0;
      beam_q <= '0;
      beam_last_q <= '0;
      addr_q <= '0;
      gate_base_q <= '0;
      beam_base_q <= '0;
      firing_stride_q <= '0;
      gate_stride_q <= '0;
    end else if (start_group) begin
      active_q <= 1'b1;
      read_bank_q <= queue_head.bank;
      firing_q <= EnsIdxW'(1);
      firing_last_q <= EnsIdxW'(queue_head.ctx.cfg.ensemble - 1'b1);
      firing_penult_q <= EnsIdxW'(queue_head.ctx.cfg.ensemble - 2'd2);
      gate_q <= '0;
      gate_last_q <= GateIdxW'(queue_head.ctx.cfg.gates - 1'b1);
      beam_q <= '0;
      beam_last_q <= BeamIdxW'(queue_head.ctx.cfg.beams - 1'b1);
      addr_q <= BankAddrW'(queue_head.firing_len);
      gate_base_q <= '0;
      beam_base_q <= '0;
      firing_stride_q <= BankAddrW'(queue_head.firing_len);
      gate_stride_q <= BankAddrW'(queue_head.ctx.cfg.beams);
    end else if (read_next) begin
      if (!firing_end) begin
        firing_q <= firing_q + 1'b1;
        addr_q   <= addr_q + firing_stride_q;
      end else if (!gate_end) begin
        firing_q <= '0;
        gate_q <= gate_q + 1'b1;
        gate_base_q <= gate_base_q + gate_stride_q;
        addr_q <= gate_base_q + gate_stride_q;
      end else if (!beam_end) begin
        firing_q <= '0;
        gate_q <= '0;
        beam_q <= beam_q + 1'b1;
        beam_base_q <= beam_base_q + 1'b1;
        gate_base_q <= beam_base_q + 1'b1;
        addr_q <= beam_base_q + 1'b1;
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  // bank ownership, each handover decided one cycle ahead
  assign write_release  = write_i && write_release_i;
  assign reader_release = read_next && at_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readable_q   <= '0;
      write_bank_q <= 1'b0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (write_release && (write_bank_q == 1'(b))) begin
          readable_q[b] <= 1'b1;
        end else if (reader_release && (read_bank_q == 1'(b))) begin
          readable_q[b] <= 1'b0;
        end
      end
      if (write_release) begin
        write_bank_q <= !write_bank_q;
      end
    end
  end

  // write grants for the cycle after next
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      release_now[b] = reader_release && (read_bank_q == 1'(b));
      release_next[b] = read_next && at_second_last && (credit_q < CreditW'(OutDepth - 1))
                        && (read_bank_q == 1'(b));
      free_soon[b] = (!readable_q[b] && !(write_release && (write_bank_q == 1'(b))))
                     || release_now[b] || release_next[b];
    end
  end

  assign next_write_bank = write_bank_q ^ write_release;
  assign write_ready_o = free_soon[next_write_bank];
  assign write_ready_swap_o = free_soon[!next_write_bank];

  // bank port registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_req_q <= '0;
      port_we_q  <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        port_we_q[b]  <= write_i && (write_bank_q == 1'(b));
        port_req_q[b] <= (write_i && (write_bank_q == 1'(b))) || (read && (read_bank == 1'(b)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      port_addr_q[b] <= (write_i && (write_bank_q == 1'(b))) ? AddrW'(write_addr_i)
                                                              : AddrW'(read_addr);
    end
    port_wdata_q <= write_data_i;
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    cfi_sram_1p #(
        .Depth(BankDepth),
        .Width(SampleBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (port_req_q[b]),
        .we_i   (port_we_q[b]),
        .addr_i (port_addr_q[b]),
        .wdata_i(port_wdata_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // read pipeline: port register, macro, data register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_mark_q[0] <= issue_mark;
    pipe_mark_q[1] <= pipe_mark_q[0];
    pipe_mark_q[2] <= pipe_mark_q[1];
    pipe_bank_q <= {pipe_bank_q[0], read_bank};
    if (pipe_valid_q[1]) begin
      read_data_q <= pipe_mark_q[1].token ? '0 : cfi_iq_t'(bank_rdata[pipe_bank_q[1]]);
    end
  end

  // output queue, sized to the reads in flight
  assign out_push = '{mark: pipe_mark_q[2], iq: read_data_q};
  assign out_pop  = m_valid_o && m_ready_i;

  cfi_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (pipe_valid_q[2]),
      .push_data_i(out_push),
      .pop_i      (out_pop),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      .full_o     (out_full),
      .count_o    (out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(issue) - CreditW'(out_pop);
    end
  end

  // group context, one entry per first beat or token in flight
  assign ctx_push = start_token || start_group;
  assign head_has_ctx = out_head.mark.token
                        || (out_head.mark.first_line && out_head.mark.first_gate
                            && out_head.mark.first_sample);
  assign ctx_pop = out_pop && head_has_ctx;

  cfi_fifo #(
      .Width($bits(cfi_ctx_t)),
      .Depth(CtxDepth)
  ) u_ctx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (ctx_push),
      .push_data_i(queue_head.ctx),
      .pop_i      (ctx_pop),
      .pop_data_o (ctx_head),
      .empty_o    (ctx_empty),
      .full_o     (ctx_full),
      .count_o    (ctx_count)
  );

  // ctx is zero between first beats so that a stalled beat stays stable
  assign m_valid_o = !out_empty;
  assign m_beat_o  = '{mark: out_head.mark, ctx: head_has_ctx ? ctx_head : '0, iq: out_head.iq};

  // ownership
  `CFI_ASSERT(CtWriteOwnBank, write_i |-> !readable_q[write_bank_q])
  `CFI_ASSERT(CtReadReleasedBank, read |-> readable_q[read_bank])
  `CFI_ASSERT(CtOneSidePerBank, !(write_i && read && (write_bank_q == read_bank)))
  `CFI_ASSERT(CtPortOneSide, (port_req_q & port_we_q) == port_we_q)
  `CFI_ASSERT(CtGoodHeadReleased,
              !queue_empty && !queue_head.ctx.dropped |-> readable_q[queue_head.bank])
  `CFI_ASSERT(CtReleaseWithDesc, write_release |-> desc_valid_i && !desc_ctx_i.dropped)
  `CFI_ASSERT(CtDescWithRelease, desc_valid_i && !desc_ctx_i.dropped |-> write_release)
  `CFI_ASSERT(CtReaderReleaseOwned, reader_release |-> readable_q[read_bank_q])

  // queues and credits
  `CFI_ASSERT(CtQueueRoom, desc_valid_i |-> !queue_full)
  `CFI_ASSERT(CtCreditBound, credit_q <= CreditW'(OutDepth))
  `CFI_ASSERT(
      CtCreditCount,
      credit_q == CreditW'(out_count) + CreditW'(pipe_valid_q[0]) + CreditW'(pipe_valid_q[1]) + CreditW'(pipe_valid_q[2]))
  `CFI_ASSERT(
      CtFlightBound,
      32'(out_count) + 32'(pipe_valid_q[0]) + 32'(pipe_valid_q[1]) + 32'(pipe_valid_q[2]) <= OutDepth)
  `CFI_ASSERT(CtOutRoom, pipe_valid_q[2] |-> !out_full || out_pop)
  `CFI_ASSERT(CtCtxRoom, ctx_push |-> !ctx_full)
  `CFI_ASSERT(CtCtxPresent, m_valid_o && head_has_ctx |-> !ctx_empty)
  `CFI_ASSERT(CtEnsembleLength, start_group |-> queue_head.ctx.cfg.ensemble >= EnsW'(2))

  // output stream
  `CFI_ASSERT_HANDSHAKE(CtOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT_KNOWN(CtOutValidKnown, m_valid_o)
  `CFI_ASSERT(CtOutMarksKnown, m_valid_o |-> !$isunknown(m_beat_o.mark))
  `CFI_ASSERT(CtOutDataKnown, m_valid_o && !m_beat_o.mark.token |-> !$isunknown(m_beat_o.iq))

  // handovers and stalls
  `CFI_COVER(CtBothHandovers, write_release && reader_release)
  `CFI_COVER(CtHandoverNextCycle, reader_release ##1 start_group)
  `CFI_COVER(CtGrantPredicted, |release_next)
  `CFI_COVER(CtCreditStall, active_q && !credit_ok)
  `CFI_COVER(CtCtxStall, !active_q && !queue_empty && credit_ok && !ctx_ok)
  `CFI_COVER(CtTokenOut, m_valid_o && m_ready_i && m_beat_o.mark.token)

  // the release order is tracked for the checks, in simulation and in the proofs
`ifndef SYNTHESIS
  `define CFI_CT_CHECKS
`elsif FORMAL
  `define CFI_CT_CHECKS
`endif

`ifdef CFI_CT_CHECKS
  // groups are read in the order they were released, each once
  localparam int unsigned SeqW = 4;
  logic [SeqW-1:0] released_q;
  logic [SeqW-1:0] started_q;
  logic [SeqW-1:0] bank_seq_q [Banks];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
      started_q  <= '0;
      bank_seq_q <= '{default: '0};
    end else begin
      if (write_release) begin
        released_q <= released_q + 1'b1;
        bank_seq_q[write_bank_q] <= released_q;
      end
      if (start_group) begin
        started_q <= started_q + 1'b1;
      end
    end
  end
`endif

`ifdef CFI_CT_CHECKS
  logic [SeqW-1:0] readable_count;
  assign readable_count = SeqW'(readable_q[0]) + SeqW'(readable_q[1]);

  // well-formed entries alternate banks from the next one to be read, each one released
  logic queue_banks_ok;
  logic queue_lengths_ok;
  logic [SeqW-1:0] queue_goods;
  logic [QueueCountW-1:0] queue_offset;
  queue_entry_t queue_entry;

  always_comb begin
    queue_banks_ok = 1'b1;
    queue_lengths_ok = 1'b1;
    queue_goods = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      queue_offset = QueueCountW'(i);
      queue_entry  = u_queue.entry_q[2'(u_queue.rd_ptr_q+2'(i))];
      if ((queue_offset < queue_count) && !queue_entry.ctx.dropped) begin
        if (!readable_q[queue_entry.bank] || (queue_entry.bank != (started_q[0] ^ queue_goods[0]))
            || (active_q && (read_bank_q == queue_entry.bank))) begin
          queue_banks_ok = 1'b0;
        end
        if (32'(queue_entry.firing_len)
            != 32'(queue_entry.ctx.cfg.gates) * 32'(queue_entry.ctx.cfg.beams)) begin
          queue_lengths_ok = 1'b0;
        end
        queue_goods = queue_goods + 1'b1;
      end
    end
  end

  // beats in flight oldest first, the output queue then the read pipeline
  localparam int unsigned Flight = OutDepth + 3;
  localparam int unsigned FlightCountW = 4;

  logic [Flight-1:0] flight_valid;
  logic [Flight-1:0] flight_first;
  logic [FlightCountW-1:0] flight_after;
  logic [FlightCountW-1:0] flight_between;
  logic [FlightCountW-1:0] flight_firsts;
  logic [FlightCountW-1:0] flight_beats;
  logic [31:0] reader_issued;
  cfi_sample_mark_t flight_mark;

  // the first beat of a group, with last markers ignored
  localparam cfi_sample_mark_t FirstMarks = '{
      first_line: 1'b1,
      first_gate: 1'b1,
      first_sample: 1'b1,
      default: 1'b0
  };

  always_comb begin
    for (int i = 0; i < OutDepth; i++) begin
      flight_mark =
          u_out.entry_q[(32'(u_out.rd_ptr_q)+i)%OutDepth][SampleBits+:$bits(cfi_sample_mark_t)];
      flight_valid[i] = (32'(i) < 32'(out_count)) && !flight_mark.token;
      flight_first[i] = ((flight_mark & FirstMarks) == FirstMarks);
    end
    for (int j = 0; j < 3; j++) begin
      flight_valid[OutDepth+j] = pipe_valid_q[2-j] && !pipe_mark_q[2-j].token;
      flight_first[OutDepth+j] = pipe_mark_q[2-j].first_line && pipe_mark_q[2-j].first_gate
                                 && pipe_mark_q[2-j].first_sample;
    end
    flight_after   = '0;
    flight_between = '0;
    flight_firsts  = '0;
    flight_beats   = '0;
    for (int k = 0; k < Flight; k++) begin
      if (flight_valid[k]) begin
        flight_beats = flight_beats + 1'b1;
        if (flight_first[k]) begin
          if (flight_firsts == FlightCountW'(1)) begin
            flight_between = flight_after;
          end
          flight_firsts = flight_firsts + 1'b1;
          flight_after  = '0;
        end else begin
          flight_after = flight_after + 1'b1;
        end
      end
    end
    reader_issued = (32'(beam_q) * (32'(gate_last_q) + 1) + 32'(gate_q)) * (32'(firing_last_q) + 1)
                    + 32'(firing_q);
  end
`endif

`ifndef SYNTHESIS
  `CFI_ASSERT(CtReadInOrder, start_group |-> bank_seq_q[queue_head.bank] == started_q)
  `CFI_ASSERT(CtReadNotAhead, released_q - started_q <= SeqW'(Banks))
  `CFI_ASSERT(CtReadableCount, readable_count == released_q - started_q + SeqW'(active_q))
  `CFI_ASSERT(CtWriteBankOrder, write_bank_q == released_q[0])
  `CFI_ASSERT(CtReadBankOrder, active_q |-> read_bank_q != started_q[0])
  `CFI_ASSERT(CtHeadBankOrder,
              !queue_empty && !queue_head.ctx.dropped |-> queue_head.bank == started_q[0])
  `CFI_ASSERT(CtActiveOwned, active_q |-> readable_q[read_bank_q])

  // invariants of the unbounded ordering proof
  `CFI_ASSERT(
      CtOutPointers,
      (32'(u_out.rd_ptr_q) < OutDepth) && (32'(out_count) <= OutDepth) && (32'(u_out.wr_ptr_q) == (32'(u_out.rd_ptr_q) + 32'(out_count)) % OutDepth))
  `CFI_ASSERT(
      CtQueuePointers,
      (32'(queue_count) <= QueueDepth) && (u_queue.wr_ptr_q == 2'(u_queue.rd_ptr_q + 2'(queue_count))))
  `CFI_ASSERT(CtQueueBanks, queue_banks_ok && (queue_goods == released_q - started_q))
  `CFI_ASSERT(CtQueueLengths, queue_lengths_ok)
  `CFI_ASSERT(CtReadSeq, active_q |-> bank_seq_q[read_bank_q] == started_q - 1'b1)
  `CFI_ASSERT(
      CtReaderStrides,
      active_q |-> (32'(firing_penult_q) + 1 == 32'(firing_last_q)) && (32'(gate_stride_q) == 32'(beam_last_q) + 1) && (32'(firing_stride_q) == (32'(gate_last_q) + 1) * (32'(beam_last_q) + 1)))
  `CFI_ASSERT(
      CtReaderWalk,
      active_q |-> ((firing_q != '0) || (gate_q != '0) || (beam_q != '0)) && (firing_q <= firing_last_q) && (gate_q <= gate_last_q) && (beam_q <= beam_last_q) && (32'(beam_base_q) == 32'(beam_q)) && (32'(gate_base_q) == 32'(beam_base_q) + 32'(gate_q) * 32'(gate_stride_q)) && (32'(addr_q) == 32'(gate_base_q) + 32'(firing_q) * 32'(firing_stride_q)))
  `CFI_ASSERT(
      CtFlightFirsts,
      (flight_firsts <= FlightCountW'(2)) && ((flight_firsts < FlightCountW'(2)) || (flight_between >= FlightCountW'(3))))
  `CFI_ASSERT(
      CtFlightActive,
      active_q |-> (flight_firsts == '0) ? (32'(flight_beats) < reader_issued) : (32'(flight_after) + 1 == reader_issued))
  `CFI_ASSERT(CtFlightIdle, !active_q && (flight_firsts != '0) |-> flight_after >= FlightCountW'(3))
`endif

`ifdef FORMAL
  // the same properties in the one-expression form that the proof flow reads
  FormalWriteOwnBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!write_i || !readable_q[write_bank_q]));
  FormalReadReleasedBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!read || readable_q[read_bank]));
  FormalOneSidePerBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(write_i && read && (write_bank_q == read_bank))));
  FormalPortOneSide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((port_req_q & port_we_q) == port_we_q));
  FormalReleaseWithDesc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_release == (desc_valid_i && !desc_ctx_i.dropped)));
  FormalGoodHeadReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (queue_empty || queue_head.ctx.dropped || readable_q[queue_head.bank]));
  FormalReadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!start_group || (bank_seq_q[queue_head.bank] == started_q)));
  FormalReadNotAhead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q - started_q <= SeqW'(Banks)));
  FormalQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!desc_valid_i || !queue_full));
  FormalOutRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pipe_valid_q[2] || !out_full || out_pop));
  FormalCtxRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ctx_push || !ctx_full));

  // invariants that close the induction
  FormalFlightBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(out_count) + 32'(pipe_valid_q[0]) + 32'(pipe_valid_q[1]) + 32'(pipe_valid_q[2])
                    <= OutDepth));
  FormalCreditCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (credit_q == CreditW'(out_count) + CreditW'(pipe_valid_q[0])
                                + CreditW'(pipe_valid_q[1]) + CreditW'(pipe_valid_q[2])));
  FormalReadableCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (readable_count == released_q - started_q + SeqW'(active_q)));
  FormalWriteBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_bank_q == released_q[0]));
  FormalReadBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!active_q || (read_bank_q != started_q[0])));
  FormalHeadBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (queue_empty || queue_head.ctx.dropped || (queue_head.bank == started_q[0])));
  FormalActiveOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!active_q || readable_q[read_bank_q]));
`endif

  `undef CFI_CT_CHECKS

endmodule
