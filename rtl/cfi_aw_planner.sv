`include "cfi_assert.svh"

module cfi_aw_planner
  import cfi_pkg::*;
#(
    parameter int unsigned AxiAddrW = 40,
    parameter int unsigned BeatIdxW = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic                start_token_i,
    input  logic                start_aborted_i,
    input  logic [   LineW-1:0] start_line_i,
    input  logic [  PitchW-5:0] start_pitch_i,
    input  logic [AxiAddrW-1:0] start_base_i,
    input  logic [   GateW-1:0] start_gates_i,
    output logic                room_o,
    output logic                burst_valid_o,
    input  logic                burst_ready_i,
    output logic                burst_token_o,
    output logic                burst_aborted_o,
    output logic [AxiAddrW-1:0] burst_addr_o,
    output logic [         3:0] burst_len_o,
    output logic [BeatIdxW-1:0] burst_end_o
);

  localparam int unsigned BeatW = GateW - 2;
  localparam int unsigned PitchBeatW = PitchW - 4;
  localparam int unsigned PitchHalfW = PitchBeatW / 2;
  localparam int unsigned PartW = LineW + PitchHalfW;
  localparam int unsigned OffsetW = LineW + PitchBeatW;
  localparam int unsigned LenW = 5;
  localparam int unsigned LineDepth = 4;
  localparam int unsigned LineIdxW = $clog2(LineDepth);
  localparam int unsigned InflightW = $clog2(LineDepth + 1);

  typedef struct packed {
    logic token;
    logic aborted;
    logic [AxiAddrW-1:0] addr;
    logic [BeatW-1:0] beats;
  } line_t;

  // line address, two multiply stages and the base add
  logic p1_valid_q;
  logic p2_valid_q;
  logic p3_valid_q;
  logic p1_token_q;
  logic p2_token_q;
  logic p3_token_q;
  logic p1_aborted_q;
  logic p2_aborted_q;
  logic p3_aborted_q;
  logic [BeatW-1:0] p1_beats_q;
  logic [BeatW-1:0] p2_beats_q;
  logic [BeatW-1:0] p3_beats_q;
  logic [AxiAddrW-1:0] p1_base_q;
  logic [AxiAddrW-1:0] p2_base_q;
  logic [PartW-1:0] p1_low_q;
  logic [PartW-1:0] p1_high_q;
  logic [OffsetW-1:0] p2_offset_q;
  logic [AxiAddrW-1:0] p3_addr_q;
  logic [BeatW-1:0] start_beats;

  assign start_beats = BeatW'((start_gates_i + GateW'(3)) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= start_i;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      p1_token_q <= start_token_i;
      p1_aborted_q <= start_aborted_i;
      p1_beats_q <= start_beats;
      p1_base_q <= start_base_i;
      p1_low_q <= start_line_i * start_pitch_i[PitchHalfW-1:0];
      p1_high_q <= start_line_i * start_pitch_i[PitchHalfW+:PitchHalfW];
    end
    if (p1_valid_q) begin
      p2_token_q <= p1_token_q;
      p2_aborted_q <= p1_aborted_q;
      p2_beats_q <= p1_beats_q;
      p2_base_q <= p1_base_q;
      p2_offset_q <= (OffsetW'(p1_high_q) << PitchHalfW) + OffsetW'(p1_low_q);
    end
    if (p2_valid_q) begin
      p3_token_q <= p2_token_q;
      p3_aborted_q <= p2_aborted_q;
      p3_beats_q <= p2_beats_q;
      p3_addr_q <= p2_base_q + AxiAddrW'({p2_offset_q, 4'b0000});
    end
  end

  // line queue, space is granted ahead through room_o
  logic [InflightW-1:0] inflight_q;
  logic line_empty;
  logic line_full;
  logic line_pop;
  logic [InflightW-1:0] line_count;
  line_t line_head;
  line_t line_push;

  assign line_push = '{
          token: p3_token_q,
          aborted: p3_aborted_q,
          addr: p3_addr_q,
          beats: p3_beats_q
      };

  cfi_fifo #(
      .Width($bits(line_t)),
      .Depth(LineDepth)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (p3_valid_q),
      .push_data_i(line_push),
      .pop_i      (line_pop),
      .pop_data_o (line_head),
      .empty_o    (line_empty),
      .full_o     (line_full),
      .count_o    (line_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(start_i) - InflightW'(line_pop);
    end
  end

  assign room_o = inflight_q < InflightW'(LineDepth);

  // burst cutting
  logic active_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [BeatW-1:0] left_q;
  logic [BeatIdxW-1:0] end_q;
  logic [LenW-1:0] page_room;
  logic [LenW-1:0] burst_beats;
  logic burst_take;
  logic burst_final;

  // beats to the next 4 KB boundary, capped at one full burst
  assign page_room = (addr_q[11:8] == 4'hF) ? LenW'(16) - LenW'(addr_q[7:4]) : LenW'(16);
  assign burst_beats = (left_q < BeatW'(page_room)) ? LenW'(left_q) : page_room;
  assign burst_final = left_q == BeatW'(burst_beats);

  assign burst_valid_o = active_q || (!line_empty && line_head.token);
  assign burst_token_o = !active_q;
  assign burst_aborted_o = !active_q && line_head.aborted;
  assign burst_addr_o = addr_q;
  assign burst_len_o = 4'(burst_beats - 1'b1);
  assign burst_end_o = end_q + BeatIdxW'(burst_beats);
  assign burst_take = burst_valid_o && burst_ready_i;
  assign line_pop = !active_q && !line_empty && (!line_head.token || burst_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      end_q <= '0;
    end else begin
      if (line_pop && !line_head.token) begin
        active_q <= 1'b1;
      end else if (burst_take && active_q && burst_final) begin
        active_q <= 1'b0;
      end
      if (burst_take && active_q) begin
        end_q <= burst_end_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_pop && !line_head.token) begin
      addr_q <= line_head.addr;
      left_q <= line_head.beats;
    end else if (burst_take && active_q) begin
      addr_q <= addr_q + AxiAddrW'({burst_beats, 4'b0000});
      left_q <= left_q - BeatW'(burst_beats);
    end
  end

  `CFI_ASSERT(LineNoOverflow, p3_valid_q |-> !line_full)
  `CFI_ASSERT(InflightBound, inflight_q <= InflightW'(LineDepth))
  `CFI_ASSERT(
      InflightCount,
      inflight_q == line_count + InflightW'(p1_valid_q) + InflightW'(p2_valid_q) + InflightW'(p3_valid_q))
  `CFI_ASSERT(StartWithRoom, start_i |-> room_o)
  `CFI_ASSERT(LineAligned, line_pop && !line_head.token |-> line_head.addr[3:0] == 4'b0000)
  `CFI_ASSERT(LineNotEmpty, line_pop && !line_head.token |-> line_head.beats != '0)
  `CFI_ASSERT(BurstInPage, active_q |-> 13'(addr_q[11:0]) + 13'({burst_beats, 4'b0000}) <= 13'h1000)
  `CFI_ASSERT(BurstBeats, active_q |-> burst_beats != '0 && burst_beats <= LenW'(16))
  // lines in flight have beats and an aligned address, kept for the checks and the proofs
`ifndef SYNTHESIS
  `define CFI_PLAN_CHECKS
`elsif FORMAL
  `define CFI_PLAN_CHECKS
`endif

`ifdef CFI_PLAN_CHECKS
  logic lines_legal;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // the aborted flag of a queued line is not checked
    line_t entry;
    // verilator lint_on UNUSEDSIGNAL
    lines_legal = !(p1_valid_q && !p1_token_q && ((p1_beats_q == '0) || (p1_base_q[3:0] != '0)))
               && !(p2_valid_q && !p2_token_q && ((p2_beats_q == '0) || (p2_base_q[3:0] != '0)))
               && !(p3_valid_q && !p3_token_q && ((p3_beats_q == '0) || (p3_addr_q[3:0] != '0)))
               && !(active_q && ((left_q == '0) || (addr_q[3:0] != '0)));
    for (int i = 0; i < LineDepth; i++) begin
      entry = u_line_fifo.entry_q[LineIdxW'(u_line_fifo.rd_ptr_q+LineIdxW'(i))];
      if ((InflightW'(i) < line_count) && !entry.token
          && ((entry.beats == '0) || (entry.addr[3:0] != '0))) begin
        lines_legal = 1'b0;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  `CFI_ASSERT(LinesLegal, lines_legal)
  `CFI_ASSERT(LineCountBound, line_count <= InflightW'(LineDepth))
  `CFI_ASSERT(LineQueuePointers,
              LineIdxW'(u_line_fifo.wr_ptr_q - u_line_fifo.rd_ptr_q) == LineIdxW'(line_count))
`endif

`ifdef FORMAL
  FormalLinesLegal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lines_legal));
  FormalLineQueuePointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (LineIdxW'(u_line_fifo.wr_ptr_q - u_line_fifo.rd_ptr_q) == LineIdxW'(line_count)));
  FormalInflightBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((inflight_q <= InflightW'(LineDepth)) && (line_count <= InflightW'(LineDepth))));
  FormalInflightCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (inflight_q == line_count + InflightW'(p1_valid_q) + InflightW'(p2_valid_q)
                                  + InflightW'(p3_valid_q)));
`endif

  `undef CFI_PLAN_CHECKS

  `CFI_ASSERT_HANDSHAKE(BurstHold, burst_valid_o, burst_ready_i, {
                        burst_token_o, burst_aborted_o, burst_addr_o, burst_len_o, burst_end_o})

endmodule
