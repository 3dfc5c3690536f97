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
  logic [BlockW-1:0] tracked_block_q;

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
      tracked_mark_q  <= s_beat.mark;
      tracked_block_q <= in_blocks_q;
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

  // order, loss and duplication: the tracked sample leaves exactly at its own place
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && out_marked) || ((track_q == TrackFlight) && (ahead_q == '0))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && (track_q == TrackFlight) && (ahead_q == '0)) || out_marked));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && out_marked) || (m_beat.beat.mark == tracked_mark_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(out_fire && out_marked) || (out_blocks_q == tracked_block_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_fire || (flight_q != '0)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(flight_q) <= Samples + 7));

  // every sample leaves with its own block's configuration and publication record
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!out_fire || (m_beat.beat.cfg.pixels == PixelsW'(out_blocks_q))));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!out_fire || (m_beat.basis.rank == RankW'(out_blocks_q))));

  // no sample of an unpublished block leaves
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_valid || (out_blocks_q != published_q)));

  // occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(u_block_store.used_q) <= Samples));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(u_block_store.used_q) + 32'(u_block_store.write_count) <= Samples));

endmodule
