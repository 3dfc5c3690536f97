`include "cfi_assert.svh"

module cfi_ingest
  import cfi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sample stream
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,
    input  logic [ 1:0] s_axis_tuser_i,

    // control
    input  logic     enable_i,
    input  cfi_cfg_t active_cfg_i,
    input  cfi_cfg_t pending_cfg_i,
    input  logic     commit_pending_i,
    output logic     commit_apply_o,
    output logic     frame_active_o,
    output logic     group_accepted_o,
    output logic     group_dropped_o,
    output logic     beat_discarded_o,
    output logic     page_hold_o,
    output logic     page_hold_page_o,

    // corner-turn writes
    output logic                    write_o,
    output logic    [BankAddrW-1:0] write_addr_o,
    output cfi_iq_t                 write_data_o,
    output logic                    write_release_o,
    input  logic                    write_ready_i,
    input  logic                    write_ready_swap_i,

    // group descriptors
    output logic                  desc_valid_o,
    input  logic                  desc_ready_i,
    output cfi_ctx_t              desc_ctx_o,
    output logic     [GroupW-1:0] desc_firing_len_o
);

  localparam int unsigned TuserFiring = 0;
  localparam int unsigned TuserGroup = 1;

  // framing state
  logic frame_open_q;
  logic in_group_q;
  logic abort_q;
  logic tready_q;
  logic [SlotW-1:0] slot_q;
  logic last_slot_q;
  logic [SlotW-1:0] slot_last_q;
  cfi_cfg_t cfg_q;
  logic [BeamIdxW-1:0] beam_q;
  logic [GateIdxW-1:0] gate_q;
  logic [EnsIdxW-1:0] firing_q;
  logic firing_due_q;
  logic [BeamIdxW-1:0] beam_last_q;
  logic [GateIdxW-1:0] gate_last_q;
  logic [EnsIdxW-1:0] firing_last_q;
  logic [BankAddrW-1:0] addr_q;

  // firing length pipeline
  logic [GroupW-1:0] part_low_q;
  logic [GroupW-1:0] part_mid_q;
  logic [GroupW-1:0] part_high_q;
  logic [GroupW-1:0] firing_len_q;

  // outputs
  logic write_q;
  logic [BankAddrW-1:0] write_addr_q;
  cfi_iq_t write_data_q;
  logic write_release_q;
  logic desc_valid_q;
  cfi_ctx_t desc_ctx_q;
  logic [GroupW-1:0] desc_firing_len_q;
  logic group_accepted_q;
  logic group_dropped_q;
  logic beat_discarded_q;
  logic page_hold_q;
  logic page_hold_page_q;

  // beat decode
  logic accept;
  logic group_start;
  logic in_group_beat;
  logic framing_error;
  logic beat_written;
  logic cut_short;
  logic opens_frame;
  logic group_done;
  logic slot_ends;
  logic discard;
  logic abort_req;
  logic abort_go;
  logic abort_next;
  logic tready_d;

  // position of the beat being taken
  logic [BeamIdxW-1:0] pos_beam;
  logic [GateIdxW-1:0] pos_gate;
  logic [EnsIdxW-1:0] pos_firing;
  logic [BeamIdxW-1:0] lim_beam;
  logic [GateIdxW-1:0] lim_gate;
  logic [EnsIdxW-1:0] lim_firing;
  logic beam_end;
  logic gate_end;
  logic firing_end;

  // next group
  cfi_cfg_t frame_cfg;
  logic start_page;
  logic [SlotW-1:0] start_slot;
  logic start_last_slot;
  logic [SlotW-1:0] abort_slot;

  assign s_axis_tready_o = tready_q && enable_i;
  assign accept = s_axis_tvalid_i && s_axis_tready_o;
  assign group_start = accept && s_axis_tuser_i[TuserGroup];
  assign in_group_beat = accept && !s_axis_tuser_i[TuserGroup] && in_group_q;
  assign framing_error = in_group_beat && (s_axis_tuser_i[TuserFiring] != firing_due_q);
  assign beat_written = in_group_beat && !framing_error;
  assign cut_short = group_start && in_group_q;
  assign opens_frame = group_start && (!frame_open_q || (in_group_q && last_slot_q));
  assign discard = (accept && !s_axis_tuser_i[TuserGroup] && !in_group_q) || framing_error;

  // abort on enable cleared
  assign abort_req = frame_open_q && (!enable_i || abort_q);
  assign abort_go = abort_req && desc_ready_i;
  assign abort_next = abort_req && !desc_ready_i;

  // position and limits
  assign pos_beam = group_start ? '0 : beam_q;
  assign pos_gate = group_start ? '0 : gate_q;
  assign pos_firing = group_start ? '0 : firing_q;
  assign frame_cfg = commit_pending_i ? pending_cfg_i : active_cfg_i;
  assign start_page = opens_frame ? frame_cfg.page : cfg_q.page;

  always_comb begin
    lim_beam   = beam_last_q;
    lim_gate   = gate_last_q;
    lim_firing = firing_last_q;
    if (opens_frame) begin
      lim_beam   = BeamIdxW'(frame_cfg.beams - 1'b1);
      lim_gate   = GateIdxW'(frame_cfg.gates - 1'b1);
      lim_firing = EnsIdxW'(frame_cfg.ensemble - 1'b1);
    end
  end

  assign beam_end   = (pos_beam == lim_beam);
  assign gate_end   = (pos_gate == lim_gate);
  assign firing_end = (pos_firing == lim_firing);
  assign group_done = beat_written && beam_end && gate_end && firing_end;
  assign slot_ends  = group_done || framing_error || cut_short;

  // slot of a new group
  always_comb begin
    if (opens_frame) begin
      start_slot = '0;
      start_last_slot = (frame_cfg.groups == SlotW'(1));
    end else begin
      start_slot = slot_q + 1'b1;
      start_last_slot = (slot_q + 1'b1 == slot_last_q);
    end
  end

  assign abort_slot = in_group_q ? slot_q : slot_q + 1'b1;

  // registered ready, one cycle ahead of the write it allows
  assign tready_d = desc_ready_i && !abort_next
                    && (group_done ? write_ready_swap_i : write_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= tready_d;
    end
  end

  // frame and group state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      in_group_q <= 1'b0;
      abort_q <= 1'b0;
      slot_q <= '0;
      last_slot_q <= 1'b0;
      slot_last_q <= SlotW'(CfgReset.groups - 1'b1);
      cfg_q <= CfgReset;
      beam_last_q <= BeamIdxW'(CfgReset.beams - 1'b1);
      gate_last_q <= GateIdxW'(CfgReset.gates - 1'b1);
      firing_last_q <= EnsIdxW'(CfgReset.ensemble - 1'b1);
    end else begin
      abort_q <= abort_next;
      if (abort_go) begin
        frame_open_q <= 1'b0;
        in_group_q   <= 1'b0;
      end else if (group_start) begin
        frame_open_q <= 1'b1;
        in_group_q <= 1'b1;
        slot_q <= start_slot;
        last_slot_q <= start_last_slot;
      end else if (slot_ends) begin
        in_group_q <= 1'b0;
        if (last_slot_q) begin
          frame_open_q <= 1'b0;
        end
      end
      if (opens_frame) begin
        cfg_q <= frame_cfg;
        slot_last_q <= SlotW'(frame_cfg.groups - 1'b1);
        beam_last_q <= lim_beam;
        gate_last_q <= lim_gate;
        firing_last_q <= lim_firing;
      end
    end
  end

  // framing counters and write address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_q <= '0;
      gate_q <= '0;
      firing_q <= '0;
      firing_due_q <= 1'b0;
      addr_q <= '0;
    end else if (group_start || beat_written) begin
      beam_q <= beam_end ? '0 : pos_beam + 1'b1;
      if (beam_end) begin
        gate_q <= gate_end ? '0 : pos_gate + 1'b1;
      end else begin
        gate_q <= pos_gate;
      end
      firing_q <= (beam_end && gate_end) ? pos_firing + 1'b1 : pos_firing;
      firing_due_q <= beam_end && gate_end;
      addr_q <= group_start ? BankAddrW'(1) : addr_q + 1'b1;
    end
  end

  // firing length G*B for the reader, three cycles behind the frame configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_low_q   <= '0;
      part_mid_q   <= '0;
      part_high_q  <= '0;
      firing_len_q <= GroupW'(CfgReset.gates * CfgReset.beams);
    end else begin
      part_low_q <= (cfg_q.beams[0] ? GroupW'(cfg_q.gates) : '0)
                    + (cfg_q.beams[1] ? GroupW'(cfg_q.gates) << 1 : '0);
      part_mid_q <= (cfg_q.beams[2] ? GroupW'(cfg_q.gates) << 2 : '0)
                    + (cfg_q.beams[3] ? GroupW'(cfg_q.gates) << 3 : '0);
      part_high_q <= cfg_q.beams[4] ? GroupW'(cfg_q.gates) << 4 : '0;
      firing_len_q <= part_low_q + part_mid_q + part_high_q;
    end
  end

  // corner-turn write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_release_q <= 1'b0;
    end else begin
      write_q <= group_start || beat_written;
      write_release_q <= group_done;
    end
  end

  always_ff @(posedge clk_i) begin
    write_addr_q <= group_start ? '0 : addr_q;
    write_data_q <= cfi_iq_t'(s_axis_tdata_i);
  end

  // descriptor push
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else begin
      desc_valid_q <= abort_go || slot_ends;
    end
  end

  always_ff @(posedge clk_i) begin
    desc_firing_len_q <= firing_len_q;
    desc_ctx_q.cfg <= cfg_q;
    if (abort_go) begin
      desc_ctx_q.slot <= abort_slot;
      desc_ctx_q.first_slot <= (abort_slot == '0);
      desc_ctx_q.last_slot <= 1'b1;
      desc_ctx_q.dropped <= 1'b1;
      desc_ctx_q.aborted <= 1'b1;
    end else begin
      desc_ctx_q.slot <= slot_q;
      desc_ctx_q.first_slot <= (slot_q == '0);
      desc_ctx_q.last_slot <= last_slot_q;
      desc_ctx_q.dropped <= !group_done;
      desc_ctx_q.aborted <= 1'b0;
    end
  end

  // control events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_accepted_q <= 1'b0;
      group_dropped_q <= 1'b0;
      beat_discarded_q <= 1'b0;
      page_hold_q <= 1'b0;
      page_hold_page_q <= 1'b0;
    end else begin
      group_accepted_q <= group_done;
      group_dropped_q <= framing_error || cut_short || (abort_go && in_group_q);
      beat_discarded_q <= discard;
      page_hold_q <= group_start || (abort_go && !in_group_q);
      page_hold_page_q <= group_start ? start_page : cfg_q.page;
    end
  end

  assign commit_apply_o = opens_frame && commit_pending_i;
  assign frame_active_o = frame_open_q;
  assign group_accepted_o = group_accepted_q;
  assign group_dropped_o = group_dropped_q;
  assign beat_discarded_o = beat_discarded_q;
  assign page_hold_o = page_hold_q;
  assign page_hold_page_o = page_hold_page_q;
  assign write_o = write_q;
  assign write_addr_o = write_addr_q;
  assign write_data_o = write_data_q;
  assign write_release_o = write_release_q;
  assign desc_valid_o = desc_valid_q;
  assign desc_ctx_o = desc_ctx_q;
  assign desc_firing_len_o = desc_firing_len_q;

  // handshakes and grants
  `CFI_ASSERT(IngestNoReadyWhileDisabled, !enable_i |-> !s_axis_tready_o)
  `CFI_ASSERT(IngestAbortNotWithBeat, abort_go |-> !accept)
  `CFI_ASSERT(IngestOnePush, !(abort_go && slot_ends))
  `CFI_ASSERT(IngestReleaseWithDesc,
              write_release_o |-> write_o && desc_valid_o && !desc_ctx_o.dropped)
  `CFI_ASSERT(IngestDescReleased, desc_valid_o && !desc_ctx_o.dropped |-> write_release_o)
  `CFI_ASSERT(IngestTokenFlags,
              desc_valid_o && desc_ctx_o.aborted |-> desc_ctx_o.dropped && desc_ctx_o.last_slot)
  `CFI_ASSERT(IngestApplyOffered, commit_apply_o |-> commit_pending_i && group_start)
  `CFI_ASSERT_KNOWN(IngestReadyKnown, s_axis_tready_o)
  `CFI_ASSERT_KNOWN(IngestWriteKnown, {write_o, desc_valid_o, page_hold_o})

  // framing counters stay inside the group
  `CFI_ASSERT(IngestBeamInRange, in_group_q |-> beam_q <= beam_last_q)
  `CFI_ASSERT(IngestGateInRange, in_group_q |-> gate_q <= gate_last_q)
  `CFI_ASSERT(IngestFiringInRange, in_group_q |-> firing_q <= firing_last_q)
  `CFI_ASSERT(IngestSlotInRange, frame_open_q |-> slot_q <= slot_last_q)
  `CFI_ASSERT(IngestGroupInFrame, in_group_q |-> frame_open_q)
  `CFI_ASSERT(IngestLastSlot, in_group_q |-> last_slot_q == (slot_q == slot_last_q))
  `CFI_ASSERT(IngestFiringDue, in_group_q |-> firing_due_q == (beam_q == '0 && gate_q == '0))

  // framing and abort cases
  `CFI_COVER(IngestCutShort, cut_short)
  `CFI_COVER(IngestCutShortLastSlot, cut_short && last_slot_q)
  `CFI_COVER(IngestFramingError, framing_error)
  `CFI_COVER(IngestCommitApply, commit_apply_o)
  `CFI_COVER(IngestCommitAtCutShort, commit_apply_o && cut_short)
  `CFI_COVER(IngestAbortPartial, abort_go && in_group_q)
  `CFI_COVER(IngestAbortBetweenSlots, abort_go && !in_group_q)
  `CFI_COVER(IngestAbortWaits, abort_next)
  `CFI_COVER(IngestBankStall, s_axis_tvalid_i && enable_i && !tready_q && desc_ready_i)

`ifndef SYNTHESIS
  // write address is the plain counter e*G*B + g*B + b
  logic [31:0] expected_addr;
  assign expected_addr = 32'(firing_q) * 32'(cfg_q.gates) * 32'(cfg_q.beams)
                         + 32'(gate_q) * 32'(cfg_q.beams) + 32'(beam_q);
  `CFI_ASSERT(IngestAddrCounter, in_group_q |-> 32'(addr_q) == expected_addr)
  `CFI_ASSERT(
      IngestAddrInGroup,
      write_o |-> 32'(write_addr_o) < 32'(cfg_q.ensemble) * 32'(cfg_q.gates) * 32'(cfg_q.beams))

  // limits follow the frame configuration and a released group has filled its samples
  logic [31:0] group_samples;
  assign group_samples = 32'(cfg_q.ensemble) * 32'(cfg_q.gates) * 32'(cfg_q.beams);
  `CFI_ASSERT(
      IngestFrameLimits,
      (32'(firing_last_q) + 1 == 32'(cfg_q.ensemble)) && (32'(gate_last_q) + 1 == 32'(cfg_q.gates)) && (32'(beam_last_q) + 1 == 32'(cfg_q.beams)))
  `CFI_ASSERT(IngestFillLimit, in_group_q |-> 32'(addr_q) < group_samples)
  `CFI_ASSERT(IngestReleaseFull, write_release_q |-> addr_q == BankAddrW'(group_samples))

  // one page hold for every descriptor, holds lead pushes by the open group only
  logic [31:0] holds_q;
  logic [31:0] pushes_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_q  <= '0;
      pushes_q <= '0;
    end else begin
      holds_q  <= holds_q + 32'(page_hold_o);
      pushes_q <= pushes_q + 32'(desc_valid_o);
    end
  end
  `CFI_ASSERT(IngestHoldPerDesc, holds_q - pushes_q <= 32'd1)
`endif

endmodule
