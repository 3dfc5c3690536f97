`include "cfi_assert.svh"

module cfi_ecf_block_store
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned Samples = StoreSamples,
    parameter int unsigned BlockDepth = 8,
    parameter int unsigned PublishDepth = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             s_valid_i,
    output logic             s_ready_o,
    input  cfi_ecf_beat_t    s_beat_i,
    input  logic             publish_valid_i,
    output logic             publish_ready_o,
    input  cfi_ecf_publish_t publish_i,
    output logic             m_valid_o,
    input  logic             m_ready_i,
    output cfi_ecf_filt_in_t m_beat_o
);

  localparam int unsigned AddrW = $clog2(Samples);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned WordAddrW = AddrW - 1;
  localparam int unsigned Words = Samples / 2;
  localparam int unsigned CountW = $clog2(Samples + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned PublishCountW = $clog2(PublishDepth + 1);
  localparam int unsigned BlockCountW = $clog2(BlockDepth + 1);

  // one stored sample, the configuration goes to the block queue
  typedef struct packed {
    cfi_ecf_mark_t mark;
    cfi_ecf_iq_t   iq;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  if (Samples != (1 << AddrW)) begin : gen_size_check
    $error("block store size must be a power of two");
  end

  // input buffer
  logic in_valid;
  logic in_ready;
  cfi_ecf_beat_t in_beat;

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

  // Port phase, writes on even cycles and reads on odd ones. The phase is kept in copies, one for the
  // control and one for each bank's address select and write enable, because a single register cannot
  // drive the sixteen macros and the selects within the cycle. The keep stops synthesis from joining them.
  (* keep *) logic read_phase_q;
  (* keep *) logic [1:0] bank_read_phase_q;
  (* keep *) logic [1:0] bank_write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_phase_q <= 1'b0;
      bank_read_phase_q <= '0;
      bank_write_phase_q <= '1;
    end else begin
      read_phase_q <= !read_phase_q;
      bank_read_phase_q <= {2{!read_phase_q}};
      bank_write_phase_q <= {2{read_phase_q}};
    end
  end

  // pointers and occupancy
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] release_ptr_q;
  logic [CountW-1:0] used_q;
  logic room_one;
  logic room_two;

  assign room_one = (used_q < CountW'(Samples));
  assign room_two = (used_q < CountW'(Samples - 1));

  // block queue, one entry per block from its last write to its last output
  logic block_push;
  logic block_pop;
  logic block_full;
  logic block_empty;
  logic [BlockCountW-1:0] block_count;
  cfi_ecf_cfg_t block_push_cfg;
  cfi_ecf_cfg_t block_cfg;

  // block ends, from the last write to the release
  logic end_pop;
  logic end_full;
  logic end_empty;
  logic [BlockCountW-1:0] end_count;
  logic [PtrW-1:0] end_push_ptr;
  logic [PtrW-1:0] end_ptr;

  // write assembly, a held sample and the skid head go in together
  logic held_valid_q;
  cfi_ecf_beat_t held_q;
  logic write_held;
  logic write_in;
  logic held_after;
  logic move_in;
  logic [1:0] write_count;
  entry_t write_first;
  entry_t write_second;

  always_comb begin
    write_held = 1'b0;
    write_in   = 1'b0;
    if (!read_phase_q) begin
      if (held_valid_q) begin
        write_held = room_one && !(held_q.mark.block_last && block_full);
        write_in = in_valid && write_held && room_two && !(in_beat.mark.block_last
                                                           && (held_q.mark.block_last || block_full));
      end else begin
        write_in = in_valid && room_one && !(in_beat.mark.block_last && block_full);
      end
    end
  end

  assign held_after = held_valid_q && !write_held;
  assign move_in = in_valid && !write_in && !held_after;
  assign in_ready = write_in || move_in;
  assign write_count = 2'(write_held) + 2'(write_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_after || move_in;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_in) begin
      held_q <= in_beat;
    end
  end

  assign write_first = held_valid_q ?
      '{mark: held_q.mark, iq: held_q.iq}
      : '{mark: in_beat.mark, iq: in_beat.iq};
  assign write_second = '{mark: in_beat.mark, iq: in_beat.iq};

  // a block ends with its last written sample
  logic held_ends;

  assign held_ends = write_held && held_q.mark.block_last;
  assign block_push = held_ends || (write_in && in_beat.mark.block_last);
  assign block_push_cfg = held_ends ? held_q.cfg : in_beat.cfg;
  assign end_push_ptr = write_ptr_q + (held_ends ? PtrW'(1) : PtrW'(write_count));

  // release of published blocks
  logic publish_push;
  logic publish_pop;
  logic publish_empty;
  logic publish_full;
  logic [PublishCountW-1:0] publish_count;
  logic publish_ready_q;
  cfi_ecf_publish_t publish_head;
  logic [PublishCountW-1:0] unreleased_q;
  logic release_block;

  assign publish_push = publish_valid_i && publish_ready_q;
  assign release_block = (unreleased_q != '0) && !end_empty;
  assign end_pop = release_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      publish_ready_q <= 1'b0;
      unreleased_q <= '0;
      release_ptr_q <= '0;
    end else begin
      publish_ready_q <= (32'(publish_count) + 32'(publish_push) - 32'(publish_pop)) < PublishDepth;
      unreleased_q <= unreleased_q + PublishCountW'(publish_push) - PublishCountW'(release_block);
      if (release_block) begin
        release_ptr_q <= end_ptr;
      end
    end
  end

  assign publish_ready_o = publish_ready_q;

  // reads, up to two released samples into the output buffer
  logic [PtrW-1:0] released;
  logic [OutCountW-1:0] out_count;
  logic read_one;
  logic read_two;
  logic [1:0] read_count;
  logic [1:0] read_count_q;
  logic read_odd_q;

  assign released   = release_ptr_q - read_ptr_q;
  assign read_one   = read_phase_q && (released != '0) && (out_count < OutCountW'(OutDepth));
  assign read_two   = read_one && (released != PtrW'(1)) && (out_count < OutCountW'(OutDepth - 1));
  assign read_count = 2'(read_one) + 2'(read_two);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      used_q <= '0;
      read_count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PtrW'(write_count);
      read_ptr_q <= read_ptr_q + PtrW'(read_count);
      used_q <= used_q + CountW'(write_count) - CountW'(read_count);
      read_count_q <= read_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_one) begin
      read_odd_q <= read_ptr_q[0];
    end
  end

  // two single-port arrays, even samples in bank 0 and odd samples in bank 1
  logic [AddrW-1:0] write_addr;
  logic [AddrW-1:0] read_addr;
  logic [WordAddrW-1:0] write_even_word;
  logic [WordAddrW-1:0] read_even_word;
  logic [1:0] bank_write;
  logic [1:0] bank_read;
  logic [WordAddrW-1:0] bank_addr[2];
  entry_t bank_wdata[2];
  logic [EntryW-1:0] bank_rdata[2];

  // the first even sample at or after a pointer lies in the next word when the pointer is odd
  assign write_addr = write_ptr_q[AddrW-1:0];
  assign read_addr = read_ptr_q[AddrW-1:0];
  assign write_even_word = write_addr[AddrW-1:1] + WordAddrW'(write_addr[0]);
  assign read_even_word = read_addr[AddrW-1:1] + WordAddrW'(read_addr[0]);

  always_comb begin
    if (write_addr[0]) begin
      bank_write[1] = (write_count != 2'd0);
      bank_write[0] = (write_count == 2'd2);
      bank_wdata[1] = write_first;
      bank_wdata[0] = write_second;
    end else begin
      bank_write[0] = (write_count != 2'd0);
      bank_write[1] = (write_count == 2'd2);
      bank_wdata[0] = write_first;
      bank_wdata[1] = write_second;
    end
    if (read_addr[0]) begin
      bank_read[1] = read_one;
      bank_read[0] = read_two;
    end else begin
      bank_read[0] = read_one;
      bank_read[1] = read_two;
    end
    bank_addr[0] = bank_read_phase_q[0] ? read_even_word : write_even_word;
    bank_addr[1] = bank_read_phase_q[1] ? read_addr[AddrW-1:1] : write_addr[AddrW-1:1];
  end

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    cfi_sram_1p #(
        .Depth(Words),
        .Width(EntryW)
    ) u_sram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_write[bank] || bank_read[bank]),
        .we_i   (bank_write_phase_q[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // output buffer
  entry_t out_first;
  entry_t out_second;
  entry_t out_head;
  logic   out_empty;
  logic   out_pop;

  assign out_first  = read_odd_q ? bank_rdata[1] : bank_rdata[0];
  assign out_second = read_odd_q ? bank_rdata[0] : bank_rdata[1];

  cfi_ecf_bs_out_buffer #(
      .Width(EntryW),
      .Depth(OutDepth)
  ) u_out_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_count_i (read_count_q),
      .push_first_i (out_first),
      .push_second_i(out_second),
      .pop_i        (out_pop),
      .pop_data_o   (out_head),
      .empty_o      (out_empty),
      .count_o      (out_count)
  );

  assign m_valid_o = !out_empty;
  assign out_pop = m_valid_o && m_ready_i;
  assign block_pop = out_pop && out_head.mark.block_last;
  assign publish_pop = block_pop;

  assign m_beat_o.basis = publish_head;
  assign m_beat_o.beat.cfg = block_cfg;
  assign m_beat_o.beat.mark = out_head.mark;
  assign m_beat_o.beat.iq = out_head.iq;

  // block, end and publication queues
  cfi_fifo #(
      .Width($bits(cfi_ecf_cfg_t)),
      .Depth(BlockDepth)
  ) u_block_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (block_push),
      .push_data_i(block_push_cfg),
      .pop_i      (block_pop),
      .pop_data_o (block_cfg),
      .empty_o    (block_empty),
      .full_o     (block_full),
      .count_o    (block_count)
  );

  cfi_fifo #(
      .Width(PtrW),
      .Depth(BlockDepth)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (block_push),
      .push_data_i(end_push_ptr),
      .pop_i      (end_pop),
      .pop_data_o (end_ptr),
      .empty_o    (end_empty),
      .full_o     (end_full),
      .count_o    (end_count)
  );

  cfi_fifo #(
      .Width($bits(cfi_ecf_publish_t)),
      .Depth(PublishDepth)
  ) u_publish_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (publish_push),
      .push_data_i(publish_i),
      .pop_i      (publish_pop),
      .pop_data_o (publish_head),
      .empty_o    (publish_empty),
      .full_o     (publish_full),
      .count_o    (publish_count)
  );

  // stream rules
  `CFI_ASSERT_HANDSHAKE(InputHold, s_valid_i, s_ready_o, s_beat_i)
  `CFI_ASSERT_HANDSHAKE(PublishHold, publish_valid_i, publish_ready_o, publish_i)
  `CFI_ASSERT_HANDSHAKE(OutputHold, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT_KNOWN(OutputValidKnown, m_valid_o)
  `CFI_ASSERT_KNOWN(PublishReadyKnown, publish_ready_o)
  `CFI_ASSERT(OutputKnown, m_valid_o |-> !$isunknown(m_beat_o))

  // occupancy and pointers
  `CFI_ASSERT(UsedBound, 32'(used_q) <= Samples)
  `CFI_ASSERT(UsedPointers, used_q == CountW'(write_ptr_q - read_ptr_q))
  `CFI_ASSERT(NoOverwrite, 32'(used_q) + 32'(write_count) <= Samples)
  `CFI_ASSERT(ReleasedWritten, (release_ptr_q - read_ptr_q) <= (write_ptr_q - read_ptr_q))
  `CFI_ASSERT(ReadReleased, 32'(read_count) <= 32'(released))
  `CFI_ASSERT(PortPhase, (read_count != 2'd0) |-> (write_count == 2'd0))
  `CFI_ASSERT(PhaseCopies,
              (bank_read_phase_q == {2{read_phase_q}}) && (bank_write_phase_q == {2{!read_phase_q}}))

  // queues
  `CFI_ASSERT(EndQueueRoom, block_push |-> !end_full)
  `CFI_ASSERT(EndWithinBlocks, end_count <= block_count)
  `CFI_ASSERT(UnreleasedBound, unreleased_q <= publish_count)
  `CFI_ASSERT(OutputHasBlock, m_valid_o |-> (!block_empty && !publish_empty))
  `CFI_ASSERT(OutputReleased, m_valid_o |-> ((32'(block_count) - 32'(end_count)) >= 32'(1)))
  `CFI_ASSERT(PublishRoom, publish_push |-> !publish_full)

  // covers
  `CFI_COVER(CoverFull, used_q == CountW'(Samples))
  `CFI_COVER(CoverStraddle, block_push && (write_count == 2'd2) && held_q.mark.block_last)
  `CFI_COVER(CoverLoneWrite, (write_count == 2'd1) && !in_valid)

  // A basis is never published before its block's last sample is stored, so that case has no cover. The
  // solver starts once the correlator has taken the block's last sample and publishes at least T(8, 2, 1) =
  // 314 cycles later. The sample is written within a few cycles, because the store cannot be full then. The
  // solver publishes into the page that the filter released after reading the last sample of the block two
  // before, so the store holds only the block before and this one.

endmodule
