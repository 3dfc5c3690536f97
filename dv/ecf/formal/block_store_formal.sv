module cfi_ecf_block_store_formal
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned Samples = 8
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          s_valid_i,
    input logic          block_last_i,
    input cfi_ecf_mark_t mark_i,
    input logic          pick_i,
    input logic          publish_valid_i,
    input logic          m_ready_i
);

  localparam int unsigned FlightW = 6;
  localparam int unsigned BlockW = 4;
  localparam int unsigned MarkLsb = $bits(cfi_ecf_iq_t);
  localparam int unsigned EntryW = MarkLsb + $bits(cfi_ecf_mark_t);
  localparam int unsigned LastBit = MarkLsb + 2;
  localparam int unsigned OutDepth = 4;

  typedef enum logic [1:0] {
    TrackWait,
    TrackFlight,
    TrackDone
  } track_e;

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  logic s_ready;
  cfi_ecf_beat_t s_beat;
  logic publish_ready;
  cfi_ecf_publish_t publish;
  logic m_valid;
  cfi_ecf_filt_in_t m_beat;

  cfi_ecf_block_store #(
      .Samples     (Samples),
      .BlockDepth  (2),
      .PublishDepth(2)
  ) u_block_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (s_valid_i),
      .s_ready_o      (s_ready),
      .s_beat_i       (s_beat),
      .publish_valid_i(publish_valid_i),
      .publish_ready_o(publish_ready),
      .publish_i      (publish),
      .m_valid_o      (m_valid),
      .m_ready_i      (m_ready_i),
      .m_beat_o       (m_beat)
  );

  logic in_fire;
  logic out_fire;
  logic publish_fire;
  logic pick;
  logic out_marked;

  assign in_fire = s_valid_i && s_ready;
  assign out_fire = m_valid && m_ready_i;
  assign publish_fire = publish_valid_i && publish_ready;
  assign out_marked = (m_beat.beat.iq.i != '0);

  // samples in flight, block counts modulo 16, and the tracked sample
  logic [FlightW-1:0] flight_q;
  logic [BlockW-1:0] in_blocks_q;
  logic [BlockW-1:0] out_blocks_q;
  logic [BlockW-1:0] published_q;
  track_e track_q;
  logic [FlightW-1:0] ahead_q;
  cfi_ecf_mark_t tracked_mark_q;

  assign pick = (track_q == TrackWait) && pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      in_blocks_q <= '0;
      out_blocks_q <= '0;
      published_q <= '0;
      track_q <= TrackWait;
      ahead_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(in_fire) - FlightW'(out_fire);
      in_blocks_q <= in_blocks_q + BlockW'(in_fire && s_beat.mark.block_last);
      out_blocks_q <= out_blocks_q + BlockW'(out_fire && m_beat.beat.mark.block_last);
      published_q <= published_q + BlockW'(publish_fire);
      if (in_fire && pick) begin
        track_q <= TrackFlight;
        ahead_q <= flight_q - FlightW'(out_fire);
      end else if (out_fire && (track_q == TrackFlight)) begin
        if (ahead_q == '0) begin
          track_q <= TrackDone;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && pick) begin
      tracked_mark_q <= s_beat.mark;
    end
  end

  // the tracked sample carries a one in the real part, every other sample a zero
  always_comb begin
    s_beat = '0;
    s_beat.cfg.pixels = PixelsW'(in_blocks_q);
    s_beat.mark = mark_i;
    s_beat.mark.block_last = block_last_i;
    s_beat.iq.i = SampleW'(pick);
    publish = '0;
    publish.rank = RankW'(published_q);
  end

  // the upstream units hold an offered transfer
  logic s_wait_q;
  cfi_ecf_beat_t s_beat_q;
  logic publish_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_wait_q <= 1'b0;
      publish_wait_q <= 1'b0;
    end else begin
      s_wait_q <= s_valid_i && !s_ready;
      publish_wait_q <= publish_valid_i && !publish_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    s_beat_q <= s_beat;
  end

  always_comb begin
    if (s_wait_q) begin
      assume (s_valid_i && (s_beat == s_beat_q));
    end
    if (publish_wait_q) begin
      assume (publish_valid_i);
    end
  end

  // where each stored sample stands in the arrival order, counted from the oldest sample stored
  localparam int unsigned Words = Samples / 2;
  localparam int unsigned AddrW = $clog2(Samples);

  logic [FlightW-1:0] stored;
  logic [FlightW-1:0] ones;
  logic tracked_in_place;
  logic [FlightW-1:0] out_count;
  logic [FlightW-1:0] transit_count;
  logic [FlightW-1:0] used_count;
  logic [FlightW-1:0] base;

  assign out_count = FlightW'(u_block_store.u_out_buffer.count_q);
  assign transit_count = FlightW'(u_block_store.read_count_q);
  assign used_count = FlightW'(u_block_store.used_q);

  // every location that can hold a sample, with the order index its sample has
  localparam int unsigned Places = Samples + 9;

  logic [Places-1:0] place_valid;
  logic [EntryW-1:0] place_entry[Places];
  logic [FlightW-1:0] place_index[Places];
  logic [EntryW-1:0] bank_word[2][Words];

  for (genvar word = 0; word < Words; word++) begin : gen_word
    assign bank_word[0][word] = u_block_store.gen_bank[0].u_sram.gen_flops.mem_q[word];
    assign bank_word[1][word] = u_block_store.gen_bank[1].u_sram.gen_flops.mem_q[word];
  end

  always_comb begin
    logic [AddrW-1:0] addr;
    logic [1:0] out_slot;
    for (int i = 0; i < OutDepth; i++) begin
      out_slot = u_block_store.u_out_buffer.rd_ptr_q + 2'(i);
      place_valid[i] = FlightW'(i) < out_count;
      place_entry[i] = u_block_store.u_out_buffer.entry_q[out_slot];
      place_index[i] = FlightW'(i);
    end
    place_valid[4] = transit_count != '0;
    place_entry[4] = u_block_store.out_first;
    place_index[4] = out_count;
    place_valid[5] = transit_count == FlightW'(2);
    place_entry[5] = u_block_store.out_second;
    place_index[5] = out_count + 1'b1;
    base = out_count + transit_count;
    for (int j = 0; j < Samples; j++) begin
      addr = u_block_store.read_ptr_q[AddrW-1:0] + AddrW'(j);
      place_valid[6+j] = FlightW'(j) < used_count;
      place_entry[6+j] = bank_word[addr[0]][addr[AddrW-1:1]];
      place_index[6+j] = base + FlightW'(j);
    end
    base = base + used_count;
    place_valid[Samples+6] = u_block_store.held_valid_q;
    place_entry[Samples+6] = {u_block_store.held_q.mark, u_block_store.held_q.iq};
    place_index[Samples+6] = base;
    base = base + FlightW'(u_block_store.held_valid_q);
    place_valid[Samples+7] = u_block_store.u_in_skid.main_valid_q;
    place_entry[Samples+7] = u_block_store.u_in_skid.main_q[EntryW-1:0];
    place_index[Samples+7] = base;
    base = base + FlightW'(u_block_store.u_in_skid.main_valid_q);
    place_valid[Samples+8] = u_block_store.u_in_skid.spare_valid_q;
    place_entry[Samples+8] = u_block_store.u_in_skid.spare_q[EntryW-1:0];
    place_index[Samples+8] = base;
    stored = base + FlightW'(u_block_store.u_in_skid.spare_valid_q);
  end

  // the tracked sample is the only marked one and stands at its own place with its own markers
  always_comb begin
    ones = '0;
    tracked_in_place = 1'b1;
    for (int k = 0; k < Places; k++) begin
      if (place_valid[k] && (place_entry[k][SampleW-1:0] != '0)) begin
        ones = ones + 1'b1;
        if ((track_q != TrackFlight) || (place_index[k] != ahead_q)
            || (place_entry[k][EntryW-1:MarkLsb] != tracked_mark_q)) begin
          tracked_in_place = 1'b0;
        end
      end
    end
  end

  // block numbers of the queued blocks, of the samples not yet written and of the next input
  logic queues_numbered;

  always_comb begin
    cfi_ecf_cfg_t queued_cfg;
    cfi_ecf_publish_t queued_record;
    logic [BlockW-1:0] next_block;
    logic [BlockW-1:0] queued_block;
    queues_numbered = 1'b1;
    for (int i = 0; i < 2; i++) begin
      queued_cfg = u_block_store.u_block_fifo.entry_q[u_block_store.u_block_fifo.rd_ptr_q + 1'(i)];
      queued_record = u_block_store.u_publish_fifo.entry_q[u_block_store.u_publish_fifo.rd_ptr_q + 1'(i)];
      queued_block = out_blocks_q + BlockW'(i);
      if ((i < 32'(u_block_store.u_block_fifo.count_q)) && (queued_cfg.pixels != PixelsW'(queued_block))) begin
        queues_numbered = 1'b0;
      end
      if ((i < 32'(u_block_store.u_publish_fifo.count_q))
          && (queued_record.rank != out_blocks_q + BlockW'(i))) begin
        queues_numbered = 1'b0;
      end
    end
    if (published_q != out_blocks_q + BlockW'(u_block_store.u_publish_fifo.count_q)) begin
      queues_numbered = 1'b0;
    end
    next_block = out_blocks_q + BlockW'(u_block_store.u_block_fifo.count_q);
    if (u_block_store.held_valid_q) begin
      if (u_block_store.held_q.cfg.pixels != PixelsW'(next_block)) queues_numbered = 1'b0;
      next_block = next_block + BlockW'(u_block_store.held_q.mark.block_last);
    end
    if (u_block_store.u_in_skid.main_valid_q) begin
      queued_cfg = u_block_store.u_in_skid.main_q[$bits(cfi_ecf_beat_t)-1-:$bits(cfi_ecf_cfg_t)];
      if (queued_cfg.pixels != PixelsW'(next_block)) queues_numbered = 1'b0;
      next_block = next_block + BlockW'(u_block_store.u_in_skid.main_q[LastBit]);
    end
    if (u_block_store.u_in_skid.spare_valid_q) begin
      queued_cfg = u_block_store.u_in_skid.spare_q[$bits(cfi_ecf_beat_t)-1-:$bits(cfi_ecf_cfg_t)];
      if (queued_cfg.pixels != PixelsW'(next_block)) queues_numbered = 1'b0;
      next_block = next_block + BlockW'(u_block_store.u_in_skid.spare_q[LastBit]);
    end
    if (in_blocks_q != next_block) queues_numbered = 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (queues_numbered));

  // pointers, ends and counts of the store
  localparam int unsigned PtrW = AddrW + 1;

  logic pointers_ordered;

  always_comb begin
    logic [PtrW-1:0] written;
    logic [PtrW-1:0] released;
    logic [PtrW-1:0] end_offset;
    logic [PtrW-1:0] last_offset;
    written = u_block_store.write_ptr_q - u_block_store.read_ptr_q;
    released = u_block_store.release_ptr_q - u_block_store.read_ptr_q;
    pointers_ordered = (32'(u_block_store.used_q) == 32'(written)) && (released <= written)
                       && (32'(written) <= Samples);
    last_offset = released;
    for (int i = 0; i < 2; i++) begin
      end_offset = u_block_store.u_end_fifo.entry_q[u_block_store.u_end_fifo.rd_ptr_q + 1'(i)]
                   - u_block_store.read_ptr_q;
      if (i < 32'(u_block_store.u_end_fifo.count_q)) begin
        if ((end_offset <= last_offset) || (end_offset > written)) pointers_ordered = 1'b0;
        last_offset = end_offset;
      end
    end
    if (u_block_store.u_end_fifo.count_q > u_block_store.u_block_fifo.count_q) pointers_ordered = 1'b0;
    if (32'(u_block_store.unreleased_q) + 32'(u_block_store.u_block_fifo.count_q)
        != 32'(u_block_store.u_publish_fifo.count_q) + 32'(u_block_store.u_end_fifo.count_q)) begin
      pointers_ordered = 1'b0;
    end
    if (32'(out_count) + 32'(transit_count) > OutDepth) pointers_ordered = 1'b0;
    if ((transit_count != '0) && u_block_store.read_phase_q) pointers_ordered = 1'b0;
    if ((u_block_store.u_block_fifo.count_q > 2'd2) || (u_block_store.u_publish_fifo.count_q > 2'd2)
        || (u_block_store.u_out_buffer.count_q > 3'd4)) begin
      pointers_ordered = 1'b0;
    end
    if (u_block_store.u_out_buffer.wr_ptr_q
        != u_block_store.u_out_buffer.rd_ptr_q + 2'(u_block_store.u_out_buffer.count_q)) begin
      pointers_ordered = 1'b0;
    end
    if ((u_block_store.u_block_fifo.wr_ptr_q
         != u_block_store.u_block_fifo.rd_ptr_q + 1'(u_block_store.u_block_fifo.count_q))
        || (u_block_store.u_end_fifo.wr_ptr_q
            != u_block_store.u_end_fifo.rd_ptr_q + 1'(u_block_store.u_end_fifo.count_q))
        || (u_block_store.u_publish_fifo.wr_ptr_q
            != u_block_store.u_publish_fifo.rd_ptr_q + 1'(u_block_store.u_publish_fifo.count_q))) begin
      pointers_ordered = 1'b0;
    end
    if (u_block_store.u_in_skid.spare_valid_q
        && !(u_block_store.u_in_skid.main_valid_q && !u_block_store.u_in_skid.ready_q)) begin
      pointers_ordered = 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pointers_ordered));

  // released samples end with a block's last sample, and every later block end in the RAM is queued
  logic ends_consistent;

  always_comb begin
    logic [FlightW-1:0] released_total;
    logic [FlightW-1:0] released_lasts;
    logic [FlightW-1:0] queued_lasts;
    logic [PtrW-1:0] queued_end;
    logic [PtrW-1:0] released_ram;
    released_ram = u_block_store.release_ptr_q - u_block_store.read_ptr_q;
    released_total = out_count + transit_count + FlightW'(released_ram);
    released_lasts = '0;
    queued_lasts = '0;
    ends_consistent = 1'b1;
    for (int k = 0; k < Samples + 6; k++) begin
      if (place_valid[k] && place_entry[k][LastBit]) begin
        if (place_index[k] < released_total) begin
          released_lasts = released_lasts + 1'b1;
        end else begin
          queued_end = u_block_store.u_end_fifo.entry_q[u_block_store.u_end_fifo.rd_ptr_q
                                                        + 1'(queued_lasts)];
          if ((queued_lasts >= FlightW'(u_block_store.u_end_fifo.count_q))
              || (queued_end != u_block_store.read_ptr_q + PtrW'(k - 6) + 1'b1)) begin
            ends_consistent = 1'b0;
          end
          queued_lasts = queued_lasts + 1'b1;
        end
      end
      if (place_valid[k] && (place_index[k] == released_total - 1'b1) && !place_entry[k][LastBit]) begin
        ends_consistent = 1'b0;
      end
    end
    if (32'(released_lasts) + 32'(u_block_store.u_end_fifo.count_q)
        != 32'(u_block_store.u_block_fifo.count_q)) begin
      ends_consistent = 1'b0;
    end
    if (queued_lasts != FlightW'(u_block_store.u_end_fifo.count_q)) ends_consistent = 1'b0;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (ends_consistent));

  // invariants that make the order properties inductive
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stored == flight_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tracked_in_place));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ones == FlightW'(track_q == TrackFlight)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (track_q != 2'd3));

  // order, loss and duplication: the tracked sample leaves exactly at its own place
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && out_marked) || ((track_q == TrackFlight) && (ahead_q == '0))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && (track_q == TrackFlight) && (ahead_q == '0)) || out_marked));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && out_marked) || (m_beat.beat.mark == tracked_mark_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_fire || (flight_q != '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(flight_q) <= Samples + 7));

  // every sample leaves with its own block's configuration and publication record
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!out_fire || (m_beat.beat.cfg.pixels == PixelsW'(out_blocks_q))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!out_fire || (m_beat.basis.rank == RankW'(out_blocks_q))));

  // no sample of an unpublished block leaves
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_valid || (out_blocks_q != published_q)));

  // reachability of the cases the proof is about
  cover property (@(posedge clk_i) disable iff (!rst_ni) (out_fire && out_marked));
  cover property (@(posedge clk_i) disable iff (!rst_ni) (32'(u_block_store.used_q) == Samples));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (u_block_store.block_push && (u_block_store.write_count == 2'd2)
                   && u_block_store.held_q.mark.block_last));
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (out_fire && out_marked && (u_block_store.read_ptr_q[AddrW] == 1'b1)));

  // occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(u_block_store.used_q) <= Samples));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(u_block_store.used_q) + 32'(u_block_store.write_count) <= Samples));

endmodule
