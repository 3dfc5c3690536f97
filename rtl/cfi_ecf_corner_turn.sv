`include "cfi_assert.svh"

module cfi_ecf_corner_turn
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned BankDepth = BlockMax,
    localparam int unsigned Banks = 2,
    localparam int unsigned AddrW = $clog2(BankDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // writes from the ingest
    input  logic                        write_i,
    input  logic        [BankAddrW-1:0] write_addr_i,
    input  cfi_ecf_iq_t                 write_data_i,
    input  logic                        write_release_i,
    output logic        [    Banks-1:0] write_ready_o,

    // block descriptors
    input  logic          desc_valid_i,
    output logic          desc_ready_o,
    input  cfi_ecf_desc_t desc_i,

    // pixel-major samples
    output logic          m_valid_o,
    input  logic          m_ready_i,
    output cfi_ecf_beat_t m_beat_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned OutDepth = 6;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned CfgDepth = 2;
  localparam int unsigned CfgCountW = $clog2(CfgDepth + 1);
  localparam int unsigned SampleBits = $bits(cfi_ecf_iq_t);

  typedef struct packed {
    cfi_ecf_mark_t mark;
    cfi_ecf_iq_t   iq;
  } out_entry_t;

  // bank ownership
  logic [Banks-1:0] readable_q;
  logic write_bank_q;
  logic write_release;
  logic reader_release;
  logic [Banks-1:0] release_now;
  logic [Banks-1:0] release_next;

  // descriptor queue
  cfi_ecf_desc_t queue_head;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [QueueCountW-1:0] queue_count;

  // reader
  logic active_q;
  logic read_bank_q;
  logic [PixelIdxW-1:0] pixel_q;
  logic [PixelIdxW-1:0] pixel_last_q;
  logic [FrameIdxW-1:0] frame_q;
  logic [FrameIdxW-1:0] frame_last_q;
  logic [FrameIdxW-1:0] frame_penult_q;
  logic [BankAddrW-1:0] addr_q;
  logic [BankAddrW-1:0] pixel_base_q;
  logic [BankAddrW-1:0] stride_q;
  logic [CreditW-1:0] credit_q;

  logic credit_ok;
  logic cfg_ok;
  logic start_block;
  logic read_next;
  logic read;
  logic read_bank;
  logic [BankAddrW-1:0] read_addr;
  logic pixel_end;
  logic frame_end;
  logic at_last;
  logic at_second_last;
  cfi_ecf_mark_t issue_mark;

  // bank ports
  logic [Banks-1:0] port_req_q;
  logic [Banks-1:0] port_we_q;
  logic [AddrW-1:0] port_addr_q[Banks];
  logic [SampleBits-1:0] port_wdata_q;
  logic [SampleBits-1:0] bank_rdata[Banks];

  // read pipeline
  logic [2:0] pipe_valid_q;
  cfi_ecf_mark_t pipe_mark_q[3];
  logic [1:0] pipe_bank_q;
  cfi_ecf_iq_t read_data_q;

  // output
  out_entry_t out_push;
  out_entry_t out_head;
  logic out_empty;
  logic out_full;
  logic [CreditW-1:0] out_count;
  logic out_pop;
  cfi_ecf_cfg_t cfg_head;
  logic cfg_pop;
  logic cfg_empty;
  logic cfg_full;
  logic [CfgCountW-1:0] cfg_count;

  // descriptor queue, one entry per well-formed block
  assign desc_ready_o = !queue_full;

  cfi_fifo #(
      .Width($bits(cfi_ecf_desc_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (desc_valid_i),
      .push_data_i(desc_i),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .empty_o    (queue_empty),
      .full_o     (queue_full),
      .count_o    (queue_count)
  );

  // reader issue
  assign credit_ok = credit_q < CreditW'(OutDepth);
  assign cfg_ok = !cfg_full;
  assign start_block = !active_q && !queue_empty && readable_q[queue_head.bank] && credit_ok
                       && cfg_ok;
  assign read_next = active_q && credit_ok;
  assign queue_pop = start_block;
  assign read = start_block || read_next;
  assign read_bank = start_block ? queue_head.bank : read_bank_q;
  assign read_addr = start_block ? '0 : addr_q;

  assign frame_end = (frame_q == frame_last_q);
  assign pixel_end = (pixel_q == pixel_last_q);
  assign at_last = frame_end && pixel_end;
  assign at_second_last = (frame_q == frame_penult_q) && pixel_end;

  // markers of the issued beat
  always_comb begin
    issue_mark = '0;
    if (start_block) begin
      issue_mark.block_first = 1'b1;
      issue_mark.pixel_first = 1'b1;
    end else begin
      issue_mark.pixel_first = (frame_q == '0);
      issue_mark.pixel_last  = frame_end;
      issue_mark.block_last  = at_last;
    end
  end

  // address walk: frame inner, pixel outer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_bank_q <= 1'b0;
      pixel_q <= '0;
      pixel_last_q <= '0;
      frame_q <= '0;
      frame_last_q <= '0;
      frame_penult_q <= '0;
      addr_q <= '0;
      pixel_base_q <= '0;
      stride_q <= '0;
    end else if (start_block) begin
      active_q <= 1'b1;
      read_bank_q <= queue_head.bank;
      pixel_q <= '0;
      pixel_last_q <= PixelIdxW'(queue_head.cfg.pixels - 1'b1);
      frame_q <= FrameIdxW'(1);
      frame_last_q <= FrameIdxW'(queue_head.cfg.frames - 1'b1);
      frame_penult_q <= FrameIdxW'(queue_head.cfg.frames - 2'd2);
      addr_q <= BankAddrW'(queue_head.cfg.pixels);
      pixel_base_q <= '0;
      stride_q <= BankAddrW'(queue_head.cfg.pixels);
    end else if (read_next) begin
      if (!frame_end) begin
        frame_q <= frame_q + 1'b1;
        addr_q  <= addr_q + stride_q;
      end else if (!pixel_end) begin
        frame_q <= '0;
        pixel_q <= pixel_q + 1'b1;
        pixel_base_q <= pixel_base_q + 1'b1;
        addr_q <= pixel_base_q + 1'b1;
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

  // the grant for a bank the reader is about to free counts that release only if its last read
  // is sure to issue next cycle, which needs a spare credit after this cycle's read
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      release_now[b] = reader_release && (read_bank_q == 1'(b));
      release_next[b] = read_next && at_second_last && (credit_q < CreditW'(OutDepth - 1))
                        && (read_bank_q == 1'(b));
      write_ready_o[b] = (!readable_q[b] && !(write_release && (write_bank_q == 1'(b))))
                         || release_now[b] || release_next[b];
    end
  end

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
      pipe_valid_q <= {pipe_valid_q[1:0], read};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_mark_q[0] <= issue_mark;
    pipe_mark_q[1] <= pipe_mark_q[0];
    pipe_mark_q[2] <= pipe_mark_q[1];
    pipe_bank_q <= {pipe_bank_q[0], read_bank};
    if (pipe_valid_q[1]) begin
      read_data_q <= cfi_ecf_iq_t'(bank_rdata[pipe_bank_q[1]]);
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
      credit_q <= credit_q + CreditW'(read) - CreditW'(out_pop);
    end
  end

  // block configuration, one entry per block with beats in flight
  assign cfg_pop = out_pop && out_head.mark.block_last;

  cfi_fifo #(
      .Width($bits(cfi_ecf_cfg_t)),
      .Depth(CfgDepth)
  ) u_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (start_block),
      .push_data_i(queue_head.cfg),
      .pop_i      (cfg_pop),
      .pop_data_o (cfg_head),
      .empty_o    (cfg_empty),
      .full_o     (cfg_full),
      .count_o    (cfg_count)
  );

  assign m_valid_o = !out_empty;
  assign m_beat_o  = '{cfg: cfg_head, mark: out_head.mark, iq: out_head.iq};

  // ownership
  `CFI_ASSERT(CtWriteOwnBank, write_i |-> !readable_q[write_bank_q])
  `CFI_ASSERT(CtReadReleasedBank, read |-> readable_q[read_bank])
  `CFI_ASSERT(CtOneSidePerBank, !(write_i && read && (write_bank_q == read_bank)))
  `CFI_ASSERT(CtPortOneSide, (port_req_q & port_we_q) == port_we_q)
  `CFI_ASSERT(CtHeadReleased, !queue_empty |-> readable_q[queue_head.bank])
  `CFI_ASSERT(CtReleaseWithDesc, write_release == desc_valid_i)
  `CFI_ASSERT(CtDescBank, desc_valid_i |-> desc_i.bank == write_bank_q)
  `CFI_ASSERT(CtReaderReleaseOwned, reader_release |-> readable_q[read_bank_q])
  `CFI_ASSERT(CtActiveOwned, active_q |-> readable_q[read_bank_q])
  `CFI_ASSERT(CtWriteInBank, write_i |-> 32'(write_addr_i) < BankDepth)

  // queues and credits
  `CFI_ASSERT(CtQueueRoom, desc_valid_i |-> desc_ready_o)
  `CFI_ASSERT(CtCreditBound, credit_q <= CreditW'(OutDepth))
  `CFI_ASSERT(
      CtCreditCount,
      credit_q == CreditW'(out_count) + CreditW'(pipe_valid_q[0]) + CreditW'(pipe_valid_q[1]) + CreditW'(pipe_valid_q[2]))
  `CFI_ASSERT(CtOutRoom, pipe_valid_q[2] |-> !out_full || out_pop)
  `CFI_ASSERT(CtCfgRoom, start_block |-> !cfg_full)
  `CFI_ASSERT(CtCfgPresent, m_valid_o |-> !cfg_empty && (cfg_count != '0))
  `CFI_ASSERT(CtBlockShape,
              start_block |-> queue_head.cfg.frames >= FramesW'(2) && queue_head.cfg.pixels != '0)

  // output stream
  `CFI_ASSERT_HANDSHAKE(CtOut, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT_KNOWN(CtOutValidKnown, m_valid_o)
  `CFI_ASSERT(CtOutKnown, m_valid_o |-> !$isunknown(m_beat_o))

  // handovers and stalls
  `CFI_COVER(CtBothHandovers, write_release && reader_release)
  `CFI_COVER(CtHandoverNextCycle, reader_release ##1 start_block)
  `CFI_COVER(CtGrantPredicted, |release_next)
  `CFI_COVER(CtCreditStall, active_q && !credit_ok)
  `CFI_COVER(CtQueueTwo, queue_full)

  // release order, kept for the checks in simulation and in the proofs
`ifndef SYNTHESIS
  `define CFI_ECF_CT_CHECKS
`elsif FORMAL
  `define CFI_ECF_CT_CHECKS
`endif

`ifdef CFI_ECF_CT_CHECKS
  localparam int unsigned SeqW = 4;

  logic [SeqW-1:0] released_q;
  logic [SeqW-1:0] started_q;
  logic [SeqW-1:0] bank_seq_q[Banks];
  logic [SeqW-1:0] readable_count;
  logic read_in_order;
  logic head_in_order;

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
      if (start_block) begin
        started_q <= started_q + 1'b1;
      end
    end
  end

  assign readable_count = SeqW'(readable_q[0]) + SeqW'(readable_q[1]);
  assign read_in_order  = !start_block || (bank_seq_q[queue_head.bank] == started_q);
  assign head_in_order  = queue_empty || (queue_head.bank == started_q[0]);
`endif

`ifndef SYNTHESIS
  // blocks are read in the order they were released, each once
  `CFI_ASSERT(CtReadInOrder, read_in_order)
  `CFI_ASSERT(CtReadNotAhead, released_q - started_q <= SeqW'(Banks))
  `CFI_ASSERT(CtReadableCount, readable_count == released_q - started_q + SeqW'(active_q))
  `CFI_ASSERT(CtQueueCount, 32'(queue_count) == 32'(SeqW'(released_q - started_q)))
  `CFI_ASSERT(CtWriteBankOrder, write_bank_q == released_q[0])
  `CFI_ASSERT(CtReadBankOrder, active_q |-> read_bank_q != started_q[0])
  `CFI_ASSERT(CtHeadBankOrder, head_in_order)
  `CFI_ASSERT(CtReadSeq, active_q |-> bank_seq_q[read_bank_q] == started_q - 1'b1)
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_release == desc_valid_i));
  FormalDescBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!desc_valid_i || (desc_i.bank == write_bank_q)));
  FormalHeadReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (queue_empty || readable_q[queue_head.bank]));
  FormalActiveOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!active_q || readable_q[read_bank_q]));
  FormalReadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (read_in_order));
  FormalReadNotAhead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q - started_q <= SeqW'(Banks)));
  FormalQueueRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!desc_valid_i || desc_ready_o));
  FormalOutRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pipe_valid_q[2] || !out_full || out_pop));
  FormalCfgRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!start_block || !cfg_full));
  FormalCfgPresent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_valid_o || !cfg_empty));

  // invariants that close the induction
  FormalCreditCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (credit_q == CreditW'(out_count) + CreditW'(pipe_valid_q[0])
                                + CreditW'(pipe_valid_q[1]) + CreditW'(pipe_valid_q[2])));
  FormalCreditBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (credit_q <= CreditW'(OutDepth)));
  FormalReadableCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (readable_count == released_q - started_q + SeqW'(active_q)));
  FormalQueueCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(queue_count) == 32'(SeqW'(released_q - started_q))));
  FormalWriteBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_bank_q == released_q[0]));
  FormalReadBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!active_q || (read_bank_q != started_q[0])));
  FormalHeadBankOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_in_order));
  FormalReadSeq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!active_q || (bank_seq_q[read_bank_q] == started_q - 1'b1)));
`endif

  `undef CFI_ECF_CT_CHECKS

endmodule
