`include "cfi_assert.svh"

module cfi_axi_writer
  import cfi_pkg::*;
#(
    parameter int unsigned AxiAddrW = 40,
    parameter int unsigned AxiIdW = 4,
    parameter logic [AxiIdW-1:0] AxiId = '0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         s_valid_i,
    output logic                         s_ready_o,
    input  cfi_rec_beat_t                s_beat_i,
    output logic                         m_axi_awvalid_o,
    input  logic                         m_axi_awready_i,
    output logic          [  AxiIdW-1:0] m_axi_awid_o,
    output logic          [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic          [         7:0] m_axi_awlen_o,
    output logic          [         2:0] m_axi_awsize_o,
    output logic          [         1:0] m_axi_awburst_o,
    output logic                         m_axi_awlock_o,
    output logic          [         3:0] m_axi_awcache_o,
    output logic          [         2:0] m_axi_awprot_o,
    output logic          [         3:0] m_axi_awqos_o,
    output logic                         m_axi_wvalid_o,
    input  logic                         m_axi_wready_i,
    output logic          [AxiDataW-1:0] m_axi_wdata_o,
    output logic          [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                         m_axi_wlast_o,
    input  logic                         m_axi_bvalid_i,
    output logic                         m_axi_bready_o,
    input  logic          [  AxiIdW-1:0] m_axi_bid_i,
    input  logic          [         1:0] m_axi_bresp_i,
    output logic                         frame_done_o,
    output logic                         frame_aborted_o,
    output logic                         axi_error_o
);

  localparam int unsigned BufDepth = 2 * AxiMaxBurst;
  localparam int unsigned BufIdxW = $clog2(BufDepth);
  localparam int unsigned BufCountW = BufIdxW + 1;
  localparam int unsigned BeatIdxW = 10;
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned BurstIdxW = 3;
  localparam int unsigned BurstPtrW = BurstIdxW + 1;
  localparam int unsigned IssueW = 8;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned FetchDepth = 3;
  localparam int unsigned FetchCountW = $clog2(FetchDepth + 1);

  typedef struct packed {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    logic [AxiAddrW-1:0] base;
    logic [PitchW-1:0] pitch;
    logic [GateW-1:0] gates;
    logic aborted;
    logic [RecordW-1:0] record;
  } in_beat_t;

  typedef struct packed {
    logic token;
    logic aborted;
    logic [AxiAddrW-1:0] addr;
    logic [3:0] len;
    logic [BeatIdxW-1:0] last_beat;
  } burst_t;

  typedef struct packed {
    logic aborted;
    logic [IssueW-1:0] target;
  } done_t;

  // input buffer, only the context fields the writer needs
  in_beat_t in_pack;
  in_beat_t in_beat;
  logic in_valid;
  logic in_ready;
  logic in_take;

  always_comb begin
    in_pack.mark = s_beat_i.mark;
    in_pack.line = s_beat_i.line;
    in_pack.base = AxiAddrW'(s_beat_i.ctx.cfg.grid_base);
    in_pack.pitch = s_beat_i.ctx.cfg.line_pitch;
    in_pack.gates = s_beat_i.ctx.cfg.gates;
    in_pack.aborted = s_beat_i.ctx.aborted;
    in_pack.record = s_beat_i.record;
  end

  cfi_skid #(
      .Width($bits(in_beat_t))
  ) u_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (in_pack),
      .m_valid_o(in_valid),
      .m_ready_i(in_ready),
      .m_data_o (in_beat)
  );

  // data buffer
  logic [RecordsPerBeat-1:0] buf_lanes_q[BufDepth];
  logic [BufIdxW-1:0] buf_wr_q;
  logic [BufIdxW-1:0] buf_rd_q;
  logic [BufIdxW-1:0] buf_fetch_q;
  logic [BufCountW-1:0] buf_count_q;
  logic [BufCountW-1:0] fetch_left_q;
  logic [BeatIdxW-1:0] commit_beats_q;
  logic [LaneW-1:0] lane_q;
  logic [LaneW-1:0] lane;
  logic [RecordsPerBeat-1:0] lane_mask;
  logic commit;
  logic buf_room;

  // planner
  logic plan_room;
  logic plan_start;
  logic burst_valid;
  logic burst_ready;
  burst_t burst_new;

  // start of a line or a token needs a planner slot, records need buffer room
  assign buf_room = buf_count_q < BufCountW'(BufDepth);
  assign in_ready = (!(in_beat.mark.first_gate || in_beat.mark.token) || plan_room)
                 && (in_beat.mark.token || buf_room);
  assign in_take = in_valid && in_ready;
  assign plan_start = in_take && (in_beat.mark.first_gate || in_beat.mark.token);

  cfi_aw_planner #(
      .AxiAddrW(AxiAddrW),
      .BeatIdxW(BeatIdxW)
  ) u_planner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (plan_start),
      .start_token_i  (in_beat.mark.token),
      .start_aborted_i(in_beat.aborted),
      .start_line_i   (in_beat.line),
      .start_pitch_i  (in_beat.pitch[PitchW-1:4]),
      .start_base_i   (in_beat.base),
      .start_gates_i  (in_beat.gates),
      .room_o         (plan_room),
      .burst_valid_o  (burst_valid),
      .burst_ready_i  (burst_ready),
      .burst_token_o  (burst_new.token),
      .burst_aborted_o(burst_new.aborted),
      .burst_addr_o   (burst_new.addr),
      .burst_len_o    (burst_new.len),
      .burst_end_o    (burst_new.last_beat)
  );

  // record packing
  assign lane = in_beat.mark.first_gate ? '0 : lane_q;
  assign commit = in_take && !in_beat.mark.token && (in_beat.mark.last_gate || (lane == '1));
  assign lane_mask = RecordsPerBeat'(((RecordsPerBeat + 1)'(2) << lane) - 1'b1);

  always_ff @(posedge clk_i) begin
    if (commit) begin
      buf_lanes_q[buf_wr_q] <= lane_mask;
    end
  end

  // each record is written into its own lane of the beat being filled
  logic buf_write;
  logic [AxiDataW-1:0] buf_write_data;
  logic [AxiDataW-1:0] buf_write_mask;
  logic [AxiDataW-1:0] buf_read_data;
  logic fetch;
  logic fetch_q;

  assign buf_write = in_take && !in_beat.mark.token;
  assign buf_write_data = {RecordsPerBeat{in_beat.record}};

  always_comb begin
    for (int r = 0; r < RecordsPerBeat; r++) begin
      buf_write_mask[r*RecordW+:RecordW] = {RecordW{lane == LaneW'(r)}};
    end
  end

  cfi_sram_1r1w #(
      .Depth(BufDepth),
      .Width(AxiDataW)
  ) u_buf_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (fetch),
      .read_addr_i (buf_fetch_q),
      .read_data_o (buf_read_data),
      .write_i     (buf_write),
      .write_addr_i(buf_wr_q),
      .write_data_i(buf_write_data),
      .write_mask_i(buf_write_mask)
  );

  // burst queue
  burst_t burst_q[BurstDepth];
  logic [BurstPtrW-1:0] burst_wr_q;
  logic [BurstPtrW-1:0] aw_ptr_q;
  logic [BurstPtrW-1:0] w_ptr_q;
  logic burst_full;

  assign burst_full = (BurstPtrW'(burst_wr_q - aw_ptr_q) == BurstPtrW'(BurstDepth))
                   || (BurstPtrW'(burst_wr_q - w_ptr_q) == BurstPtrW'(BurstDepth));
  assign burst_ready = !burst_full;

  always_ff @(posedge clk_i) begin
    if (burst_valid && burst_ready) begin
      burst_q[burst_wr_q[BurstIdxW-1:0]] <= burst_new;
    end
  end

  // write address channel
  burst_t aw_head;
  logic aw_pending;
  logic aw_buffered;
  logic [BeatIdxW-1:0] aw_gap;
  logic aw_credit;
  logic aw_issue;
  logic aw_token;
  logic [IssueW-1:0] aw_issued_q;
  logic [IssueW-1:0] b_count_q;
  logic [IssueW-1:0] outstanding;
  logic awvalid_q;
  logic [AxiAddrW-1:0] awaddr_q;
  logic [3:0] awlen_q;

  logic done_full;
  logic done_empty;
  done_t done_head;

  assign aw_head = burst_q[aw_ptr_q[BurstIdxW-1:0]];
  assign aw_pending = aw_ptr_q != burst_wr_q;
  assign aw_gap = commit_beats_q - aw_head.last_beat;
  assign aw_buffered = !aw_gap[BeatIdxW-1];
  assign outstanding = aw_issued_q - b_count_q;
  assign aw_credit = outstanding < IssueW'(AxiMaxOutstanding);
  assign aw_issue = aw_pending && !aw_head.token && aw_buffered && aw_credit
                 && (!awvalid_q || m_axi_awready_i);
  assign aw_token = aw_pending && aw_head.token && !done_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q   <= 1'b0;
      aw_issued_q <= '0;
    end else begin
      if (aw_issue) begin
        awvalid_q   <= 1'b1;
        aw_issued_q <= aw_issued_q + 1'b1;
      end else if (m_axi_awready_i) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_issue) begin
      awaddr_q <= aw_head.addr;
      awlen_q  <= aw_head.len;
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o = AxiId;
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = 8'(awlen_q);
  assign m_axi_awsize_o = AxiSize16;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'b0000;

  // write data channel
  logic w_token;
  logic [3:0] w_len;
  logic [BeatIdxW-1:0] w_last_beat;
  logic w_pending;
  logic w_buffered;
  logic [BeatIdxW-1:0] w_gap;
  logic w_skip;
  logic w_start;
  logic w_next;
  logic w_load;
  logic w_last;
  logic [3:0] w_left_q;
  logic wvalid_q;
  logic wlast_q;
  logic [AxiDataW-1:0] wdata_q;
  logic [AxiStrbW-1:0] wstrb_q;
  logic w_slot_free;
  logic [BeatIdxW-1:0] w_commit_beats_q;
  logic [FetchCountW-1:0] fetch_count;
  logic fetch_empty;
  logic [AxiDataW-1:0] fetch_head;

  // beat prefetch, up to three beats read ahead of the W output register
  assign fetch = (fetch_left_q != '0)
              && (FetchCountW'(fetch_count) + FetchCountW'(fetch_q) < FetchCountW'(FetchDepth));

  // verilator lint_off PINCONNECTEMPTY
  cfi_fifo #(
      .Width(AxiDataW),
      .Depth(FetchDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (fetch_q),
      .push_data_i(buf_read_data),
      .pop_i      (w_load),
      .pop_data_o (fetch_head),
      .empty_o    (fetch_empty),
      .full_o     (),
      .count_o    (fetch_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign w_token = burst_q[w_ptr_q[BurstIdxW-1:0]].token;
  assign w_len = burst_q[w_ptr_q[BurstIdxW-1:0]].len;
  assign w_last_beat = burst_q[w_ptr_q[BurstIdxW-1:0]].last_beat;
  assign w_pending = w_ptr_q != burst_wr_q;
  assign w_gap = w_commit_beats_q - w_last_beat;
  assign w_buffered = !w_gap[BeatIdxW-1];
  assign w_slot_free = !wvalid_q || m_axi_wready_i;
  assign w_skip = (w_left_q == '0) && w_pending && w_token;
  assign w_start = (w_left_q == '0) && w_pending && !w_token && w_buffered && !fetch_empty
                && w_slot_free;
  assign w_next = (w_left_q != '0) && w_slot_free;
  assign w_load = w_start || w_next;
  assign w_last = w_start ? (w_len == '0) : (w_left_q == 4'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      w_left_q <= '0;
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
      end else if (m_axi_wready_i) begin
        wvalid_q <= 1'b0;
      end
      if (w_start) begin
        w_left_q <= w_len;
      end else if (w_next) begin
        w_left_q <= w_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      wlast_q <= w_last;
      wdata_q <= fetch_head;
      for (int r = 0; r < RecordsPerBeat; r++) begin
        wstrb_q[r*4+:4] <= {4{buf_lanes_q[buf_rd_q][r]}};
      end
    end
  end

  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wdata_o  = wdata_q;
  assign m_axi_wstrb_o  = wstrb_q;
  assign m_axi_wlast_o  = wlast_q;

  // queue and buffer pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_fetch_q <= '0;
      buf_count_q <= '0;
      fetch_left_q <= '0;
      fetch_q <= 1'b0;
      commit_beats_q <= '0;
      w_commit_beats_q <= '0;
      lane_q <= '0;
    end else begin
      if (burst_valid && burst_ready) begin
        burst_wr_q <= burst_wr_q + 1'b1;
      end
      if (aw_issue || aw_token) begin
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (w_skip || (w_load && w_last)) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (in_take && !in_beat.mark.token) begin
        lane_q <= lane + 1'b1;
      end
      if (commit) begin
        buf_wr_q <= buf_wr_q + 1'b1;
        commit_beats_q <= commit_beats_q + 1'b1;
      end
      if (w_load) begin
        buf_rd_q <= buf_rd_q + 1'b1;
      end
      if (fetch) begin
        buf_fetch_q <= buf_fetch_q + 1'b1;
      end
      buf_count_q <= buf_count_q + BufCountW'(commit) - BufCountW'(w_load);
      fetch_left_q <= fetch_left_q + BufCountW'(commit) - BufCountW'(fetch);
      fetch_q <= fetch;
      w_commit_beats_q <= commit_beats_q;
    end
  end

  // write responses and frame completion
  logic bready_q;
  logic b_take;
  logic done;
  logic [IssueW-1:0] done_gap;
  logic frame_done_q;
  logic frame_aborted_q;
  logic axi_error_q;
  done_t done_push;

  assign b_take = m_axi_bvalid_i && bready_q;
  assign done_push = '{aborted: aw_head.aborted, target: aw_issued_q};
  assign done_gap = b_count_q - done_head.target;
  assign done = !done_empty && !done_gap[IssueW-1];

  // verilator lint_off PINCONNECTEMPTY
  cfi_fifo #(
      .Width($bits(done_t)),
      .Depth(DoneDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_token),
      .push_data_i(done_push),
      .pop_i      (done),
      .pop_data_o (done_head),
      .empty_o    (done_empty),
      .full_o     (done_full),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      b_count_q <= '0;
      frame_done_q <= 1'b0;
      frame_aborted_q <= 1'b0;
      axi_error_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (b_take) begin
        b_count_q <= b_count_q + 1'b1;
      end
      frame_done_q <= done;
      frame_aborted_q <= done && done_head.aborted;
      axi_error_q <= b_take && (m_axi_bresp_i != RespOkay);
    end
  end

  assign m_axi_bready_o = bready_q;
  assign frame_done_o = frame_done_q;
  assign frame_aborted_o = frame_aborted_q;
  assign axi_error_o = axi_error_q;

  // input framing
  logic in_line_q;
  logic [GateW-1:0] in_gate_q;
  logic [GateW-1:0] in_gates_q;
  logic [GateW-1:0] in_gate_next;

  assign in_gate_next = in_beat.mark.first_gate ? GateW'(1) : in_gate_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_line_q  <= 1'b0;
      in_gate_q  <= '0;
      in_gates_q <= '0;
    end else if (in_take && !in_beat.mark.token) begin
      in_line_q <= !in_beat.mark.last_gate;
      in_gate_q <= in_gate_next;
      if (in_beat.mark.first_gate) begin
        in_gates_q <= in_beat.gates;
      end
    end
  end

  `CFI_ASSERT(InFirstOpensLine, in_take && in_beat.mark.first_gate |-> !in_line_q)
  `CFI_ASSERT(InGateInsideLine,
              in_take && !in_beat.mark.first_gate && !in_beat.mark.token |-> in_line_q)
  `CFI_ASSERT(InTokenBetweenLines, in_take && in_beat.mark.token |-> !in_line_q)
  `CFI_ASSERT(InTokenAlone,
              in_take && in_beat.mark.token |-> !in_beat.mark.first_gate && !in_beat.mark.last_gate)
  `CFI_ASSERT(
      InLineLength,
      in_take && in_beat.mark.last_gate && !in_beat.mark.token |-> in_gate_next == (in_beat.mark.first_gate ? in_beat.gates : in_gates_q))

  // buffers
  `CFI_ASSERT(BufNoOverflow, commit |-> buf_count_q < BufCountW'(BufDepth) || w_load)
  `CFI_ASSERT(BufNoUnderflow, w_load |-> buf_count_q != '0)
  `CFI_ASSERT(BufBurstHeld, w_next |-> buf_count_q != '0)
  `CFI_ASSERT(FetchBehindCommit, fetch_left_q <= buf_count_q)
  `CFI_ASSERT(FetchBeatReady, w_load |-> !fetch_empty)
  `CFI_ASSERT(BurstQueueNoOverflow, burst_valid && burst_ready |-> !burst_full)
  `CFI_ASSERT(DoneNoOverflow, aw_token |-> !done_full)
  `CFI_ASSERT(OutstandingIssued, outstanding <= IssueW'(AxiMaxOutstanding))

  // axi master rules
  `CFI_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `CFI_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  `CFI_ASSERT_KNOWN(BReadyKnown, m_axi_bready_o)
  `CFI_ASSERT_KNOWN(DoneKnown, {frame_done_o, frame_aborted_o, axi_error_o})
  `CFI_ASSERT(AwPayloadKnown, m_axi_awvalid_o |-> !$isunknown({m_axi_awaddr_o, m_axi_awlen_o}))
  `CFI_ASSERT(WPayloadKnown, m_axi_wvalid_o |-> !$isunknown({m_axi_wstrb_o, m_axi_wlast_o}))
  `CFI_ASSERT_HANDSHAKE(AwHold, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `CFI_ASSERT_HANDSHAKE(WHold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                m_axi_wlast_o})
  `CFI_ASSERT(WNoGapInBurst, m_axi_wvalid_o && m_axi_wready_i && !m_axi_wlast_o |=> m_axi_wvalid_o)
  `CFI_ASSERT(AwMaxBurst, m_axi_awvalid_o |-> m_axi_awlen_o < 8'(AxiMaxBurst))
  `CFI_ASSERT(
      AwNo4kCross,
      m_axi_awvalid_o |-> 13'(m_axi_awaddr_o[11:0]) + {1'b0, m_axi_awlen_o, 4'b0000} < 13'h1000)
  `CFI_ASSERT(AwAligned, m_axi_awvalid_o |-> m_axi_awaddr_o[3:0] == 4'b0000)
  `CFI_ASSERT(WStrbLanes, m_axi_wvalid_o |-> m_axi_wstrb_o[3:0] == 4'hF)

  // pin and buffer bookkeeping, kept for the checks in simulation and in the proofs
`ifndef SYNTHESIS
  `define CFI_WR_CHECKS
`elsif FORMAL
  `define CFI_WR_CHECKS
`endif

`ifdef CFI_WR_CHECKS
  localparam int unsigned ProgressW = 2;
  localparam int unsigned ProgressMax = 1;

  logic aw_take;
  logic w_take;
  logic [7:0] w_beats_q;
  logic [IssueW-1:0] aw_accepted_q;
  logic [IssueW-1:0] w_bursts_q;
  logic [BeatIdxW-1:0] aw_lead_q;
  logic [BeatIdxW-1:0] aw_beats;
  logic port_free;
  logic aw_held;
  logic w_held;
  logic [ProgressW-1:0] start_wait_q;

  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign w_take = m_axi_wvalid_o && m_axi_wready_i;
  assign aw_beats = BeatIdxW'(aw_head.len) + 1'b1;

  // a buffered burst at either queue head that stays although the port is ready
  assign port_free = m_axi_awready_i && m_axi_wready_i;
  assign aw_held = aw_pending && !aw_head.token && aw_buffered && aw_credit && !aw_issue;
  assign w_held = (w_left_q == '0) && w_pending && !w_token && w_buffered && !w_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
      aw_accepted_q <= '0;
      w_bursts_q <= '0;
      aw_lead_q <= '0;
      start_wait_q <= '0;
    end else begin
      if (aw_take) begin
        aw_accepted_q <= aw_accepted_q + 1'b1;
      end
      if (w_take) begin
        if (m_axi_wlast_o) begin
          w_beats_q  <= '0;
          w_bursts_q <= w_bursts_q + 1'b1;
        end else begin
          w_beats_q <= w_beats_q + 1'b1;
        end
      end
      aw_lead_q <= aw_lead_q + BeatIdxW'(commit) - (aw_issue ? aw_beats : '0);
      if (!(aw_held || w_held) || !port_free) begin
        start_wait_q <= '0;
      end else if (start_wait_q != '1) begin
        start_wait_q <= start_wait_q + 1'b1;
      end
    end
  end

  // every burst waiting for AW is aligned and stays inside its page
  logic [BurstPtrW-1:0] aw_window;
  logic queue_in_page;

  assign aw_window = burst_wr_q - aw_ptr_q;

  always_comb begin
    logic [BurstIdxW-1:0] index;
    queue_in_page = 1'b1;
    for (int i = 0; i < BurstDepth; i++) begin
      index = BurstIdxW'(aw_ptr_q + BurstPtrW'(i));
      if ((BurstPtrW'(i) < aw_window) && !burst_q[index].token
          && ((burst_q[index].addr[3:0] != '0)
              || (13'(burst_q[index].addr[11:0]) + 13'({burst_q[index].len, 4'b0000}) >= 13'h1000)))
      begin
        queue_in_page = 1'b0;
      end
    end
  end

  // running beat counts that tie the burst queue to the buffer and to both channels
  logic [BeatIdxW-1:0] loaded_total;
  logic [BeatIdxW-1:0] issued_total;
  logic [BurstPtrW-1:0] w_window;
  logic [BurstPtrW-1:0] queue_window;
  logic [BeatIdxW-1:0] aw_origin;
  logic [BeatIdxW-1:0] w_origin;
  logic [BeatIdxW-1:0] w_started;
  logic queue_chained;

  assign loaded_total = commit_beats_q - BeatIdxW'(buf_count_q);
  assign issued_total = commit_beats_q - aw_lead_q;
  assign w_window = burst_wr_q - w_ptr_q;
  assign queue_window = (aw_window > w_window) ? aw_window : w_window;
  assign w_started = (w_left_q != '0) ? BeatIdxW'(w_len) + 1'b1 - BeatIdxW'(w_left_q) : '0;

  // each burst ends where the planner's count, less the later bursts, says
  always_comb begin
    logic [BurstIdxW-1:0] index;
    logic [ BeatIdxW-1:0] origin;
    origin = u_planner.end_q;
    queue_chained = 1'b1;
    aw_origin = origin;
    w_origin = origin;
    for (int i = 0; i < BurstDepth; i++) begin
      index = BurstIdxW'(burst_wr_q - BurstPtrW'(i + 1));
      if ((BurstPtrW'(i) < queue_window) && !burst_q[index].token) begin
        if (burst_q[index].last_beat != origin) begin
          queue_chained = 1'b0;
        end
        origin = origin - BeatIdxW'(burst_q[index].len) - 1'b1;
      end
      if (BurstPtrW'(i + 1) == aw_window) begin
        aw_origin = origin;
      end
      if (BurstPtrW'(i + 1) == w_window) begin
        w_origin = origin;
      end
    end
  end

  // prefetch state, at least two beats ahead once two were committed two cycles before
  logic [BufCountW-1:0] fetch_ahead;
  logic [BufCountW-1:0] commit_step;
  logic [FetchCountW:0] fetch_wrap;
  logic fetch_split;
  logic fetch_near;
  logic w_burst_held;
  logic w_register;

  assign fetch_ahead = BufCountW'(fetch_count) + BufCountW'(fetch_q);
  assign commit_step = BufCountW'(commit_beats_q - w_commit_beats_q);
  assign fetch_wrap = (FetchCountW + 1)'(u_fetch_fifo.rd_ptr_q) + (FetchCountW + 1)'(fetch_count);
  assign fetch_split = (fetch_left_q <= buf_count_q) && (buf_count_q <= BufCountW'(BufDepth))
                    && (fetch_ahead == buf_count_q - fetch_left_q)
                    && (fetch_ahead <= BufCountW'(FetchDepth))
                    && (u_fetch_fifo.rd_ptr_q < 2'(FetchDepth))
                    && ((FetchCountW + 1)'(u_fetch_fifo.wr_ptr_q)
                        == ((fetch_wrap >= (FetchCountW + 1)'(FetchDepth))
                            ? fetch_wrap - (FetchCountW + 1)'(FetchDepth) : fetch_wrap));
  assign fetch_near = (commit_beats_q - w_commit_beats_q <= BeatIdxW'(1))
                   && ((buf_count_q >= commit_step + BufCountW'(2)) ? (fetch_ahead >= BufCountW'(2))
                       : (fetch_ahead + commit_step >= buf_count_q));
  assign w_burst_held = (w_left_q == '0)
                     || (w_pending && !w_token && (w_left_q <= w_len)
                         && (buf_count_q >= BufCountW'(w_left_q)) && !fetch_empty
                         && ((w_left_q < 4'd2) || (fetch_ahead >= BufCountW'(2))) && wvalid_q);
  assign w_register = (!wvalid_q || wlast_q || (w_left_q != '0))
                   && (wvalid_q ? (w_beats_q + 8'(w_left_q) < 8'(AxiMaxBurst)) : (w_beats_q == '0));

  // a line held in the input buffer has 1 to GateMax gates and an aligned base
  // verilator lint_off UNUSEDSIGNAL
  // only the line fields of the spare entry are checked
  in_beat_t spare_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic in_legal;
  logic spare_legal;

  assign spare_beat = u_skid.spare_q;
  assign in_legal = !in_valid || !in_beat.mark.first_gate
                 || ((in_beat.gates != '0) && (in_beat.gates <= GateW'(GateMax))
                     && (in_beat.base[3:0] == '0));
  assign spare_legal = !u_skid.spare_valid_q || !spare_beat.mark.first_gate
                    || ((spare_beat.gates != '0) && (spare_beat.gates <= GateW'(GateMax))
                        && (spare_beat.base[3:0] == '0));
`endif

`ifndef SYNTHESIS
  // burst lengths and records seen at the pins, in order
  localparam int unsigned LogDepth = 32;
  localparam int unsigned RecLogDepth = 256;

  logic [7:0] aw_log_q[LogDepth];
  logic [7:0] w_log_q[LogDepth];
  logic [5:0] aw_log_wr_q;
  logic [5:0] aw_log_rd_q;
  logic [5:0] w_log_wr_q;
  logic [5:0] w_log_rd_q;
  logic log_match;
  logic [RecordW-1:0] rec_log_q[RecLogDepth];
  logic [8:0] rec_log_wr_q;
  logic [8:0] rec_log_rd_q;
  logic [2:0] w_lanes;
  logic w_lanes_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_log_wr_q <= '0;
      aw_log_rd_q <= '0;
      w_log_wr_q  <= '0;
      w_log_rd_q  <= '0;
    end else begin
      if (aw_take) begin
        aw_log_q[aw_log_wr_q[4:0]] <= m_axi_awlen_o;
        aw_log_wr_q <= aw_log_wr_q + 1'b1;
      end
      if (w_take && m_axi_wlast_o) begin
        w_log_q[w_log_wr_q[4:0]] <= w_beats_q;
        w_log_wr_q <= w_log_wr_q + 1'b1;
      end
      if (log_match) begin
        aw_log_rd_q <= aw_log_rd_q + 1'b1;
        w_log_rd_q  <= w_log_rd_q + 1'b1;
      end
    end
  end

  assign log_match = (aw_log_rd_q != aw_log_wr_q) && (w_log_rd_q != w_log_wr_q);

  // records in input order, each taken once by a strobed W lane
  always_comb begin
    w_lanes = '0;
    w_lanes_match = 1'b1;
    for (int r = 0; r < RecordsPerBeat; r++) begin
      if (m_axi_wstrb_o[r*4]) begin
        w_lanes = w_lanes + 1'b1;
        if (m_axi_wdata_o[r*RecordW+:RecordW] !== rec_log_q[8'(rec_log_rd_q+9'(r))]) begin
          w_lanes_match = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_log_wr_q <= '0;
      rec_log_rd_q <= '0;
    end else begin
      if (s_valid_i && s_ready_o && !s_beat_i.mark.token) begin
        rec_log_q[rec_log_wr_q[7:0]] <= s_beat_i.record;
        rec_log_wr_q <= rec_log_wr_q + 1'b1;
      end
      if (w_take) begin
        rec_log_rd_q <= rec_log_rd_q + 9'(w_lanes);
      end
    end
  end

  `CFI_ASSERT(BurstBeatsMatchLen,
              log_match |-> aw_log_q[aw_log_rd_q[4:0]] == w_log_q[w_log_rd_q[4:0]])
  `CFI_ASSERT(WBurstNotTooLong, m_axi_wvalid_o |-> w_beats_q < 8'(AxiMaxBurst))
  `CFI_ASSERT(
      LogNoOverflow,
      6'(aw_log_wr_q - aw_log_rd_q) < 6'(LogDepth) && 6'(w_log_wr_q - w_log_rd_q) < 6'(LogDepth))
  `CFI_ASSERT(OutstandingMax, IssueW'(aw_accepted_q - b_count_q) <= IssueW'(AxiMaxOutstanding))
  `CFI_ASSERT(BIdMatches, b_take |-> m_axi_bid_i == AxiId)
  `CFI_ASSERT(BOnlyOutstanding, b_take |-> aw_accepted_q != b_count_q)
  `CFI_ASSERT(BOnlyIssued, b_take |-> outstanding != '0)
  `CFI_ASSERT(WInsideBurst, w_beats_q != '0 |-> m_axi_wvalid_o)
  `CFI_ASSERT(AwWholeBurstBuffered, aw_issue |-> aw_lead_q >= aw_beats)
  `CFI_ASSERT(WRecordsInOrder, w_take |-> w_lanes_match)
  `CFI_ASSERT(WLanesAccepted, w_take |-> 9'(rec_log_wr_q - rec_log_rd_q) >= 9'(w_lanes))
  `CFI_ASSERT(RecLogNoOverflow, 9'(rec_log_wr_q - rec_log_rd_q) < 9'(RecLogDepth))
  `CFI_ASSERT(WStrbPrefix,
              m_axi_wvalid_o |-> m_axi_wstrb_o == AxiStrbW'((33'd1 << (4 * 32'(w_lanes))) - 1'b1))
  `CFI_ASSERT(BurstStartProgress, start_wait_q <= ProgressW'(ProgressMax))
  `CFI_ASSERT(AcceptedIssued, aw_accepted_q == aw_issued_q - IssueW'(awvalid_q))
  `CFI_ASSERT(QueueInPage, queue_in_page)
  `CFI_ASSERT(InLineLegal, in_legal && spare_legal)
  `CFI_ASSERT(QueueWindows,
              aw_window <= BurstPtrW'(BurstDepth) && w_window <= BurstPtrW'(BurstDepth))
  `CFI_ASSERT(QueueChained, queue_chained)
  `CFI_ASSERT(AwOrigin, aw_origin == issued_total)
  `CFI_ASSERT(WOrigin, w_origin + w_started == loaded_total)
  `CFI_ASSERT(FetchSplit, fetch_split)
  `CFI_ASSERT(FetchNear, fetch_near)
  `CFI_ASSERT(WBurstHeld, w_burst_held)
  `CFI_ASSERT(WRegister, w_register)
`endif

`ifdef FORMAL
  // the same properties in the one-expression form that the proof flow reads
  FormalOutstandingMax :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (IssueW'(aw_accepted_q - b_count_q) <= IssueW'(AxiMaxOutstanding)));
  FormalIssuedMax :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (outstanding <= IssueW'(AxiMaxOutstanding)));
  FormalBOnlyOutstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_take || (aw_accepted_q != b_count_q)));
  FormalBOnlyIssued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_take || (outstanding != '0)));
  FormalWInsideBurst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((w_beats_q == '0) || m_axi_wvalid_o));
  FormalWBurstNotTooLong :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_axi_wvalid_o || (w_beats_q < 8'(AxiMaxBurst))));
  FormalAwMaxBurst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_axi_awvalid_o || (m_axi_awlen_o < 8'(AxiMaxBurst))));
  FormalAwNo4kCross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_axi_awvalid_o
                    || (13'(m_axi_awaddr_o[11:0]) + {1'b0, m_axi_awlen_o, 4'b0000} < 13'h1000)));
  FormalAwWholeBurstBuffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!aw_issue || (aw_lead_q >= aw_beats)));
  FormalBurstStartProgress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_wait_q <= ProgressW'(ProgressMax)));

  // invariants that close the induction
  FormalAcceptedIssued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aw_accepted_q == aw_issued_q - IssueW'(awvalid_q)));
  FormalQueueInPage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_in_page));
  FormalInLineLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_legal && spare_legal));
  FormalFetchBeatReady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_load || !fetch_empty));
  FormalQueueWindows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((aw_window <= BurstPtrW'(BurstDepth)) && (w_window <= BurstPtrW'(BurstDepth))));
  FormalQueueChained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_chained));
  FormalAwOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aw_origin == issued_total));
  FormalWOrigin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (w_origin + w_started == loaded_total));
  FormalFetchSplit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_split));
  FormalFetchNear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fetch_near));
  FormalWBurstHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (w_burst_held));
  FormalWRegister :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (w_register));
`endif

  `undef CFI_WR_CHECKS

endmodule
