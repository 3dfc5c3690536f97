module tb_spatial_avg;

  import cfi_pkg::*;
  import cfi_model_pkg::*;

  localparam int WatchdogCycles = 200000;
  // autocorrelation sums: R0 at most 2^66, |R1_re| and |R1_im| below 2^66
  localparam int ValueBits = 66;
  localparam cfi_wide_t ValueLimit = cfi_wide_t'(1) <<< ValueBits;

  typedef enum int {
    SlotGroup,
    SlotDropped,
    SlotAbort
  } slot_kind_e;

  typedef struct {
    int ensemble;
    int gates;
    int beams;
    int groups;
    int axial;
    int lateral;
    slot_kind_e slots[$];
  } frame_t;

  typedef struct {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_ctx_t ctx;
    cfi_sum_val_t sum;
    bit check_ctx;
  } expected_t;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic s_valid_i;
  logic s_ready_o;
  cfi_acf_beat_t s_beat_i;
  logic m_valid_o;
  logic m_ready_i;
  cfi_sum_beat_t m_beat_o;

  always #1 clk_i = ~clk_i;

  cfi_spatial_avg dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .s_valid_i (s_valid_i),
    .s_ready_o (s_ready_o),
    .s_beat_i  (s_beat_i),
    .m_valid_o (m_valid_o),
    .m_ready_i (m_ready_i),
    .m_beat_o  (m_beat_o)
  );

  // handshake rules
  `include "cfi_unit_ports.svh"
  `CFI_ASSERT(OutMarkKnown, m_valid_o |-> !$isunknown(m_beat_o.mark))
  `CFI_ASSERT(OutSumKnown, m_valid_o && !m_beat_o.mark.token |-> !$isunknown(m_beat_o.sum))

  cfi_avg_model model = new();
  frame_t frames[$];
  expected_t expected[$];
  int errors;
  int cycle;
  int last_progress;
  int beats_out;
  int frames_done;
  int ready_percent = 100;
  bit count_stalls;
  int stall_cycles;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic cfi_wide_t random_below(cfi_wide_t limit);
    cfi_wide_t value = {1'b0, 127'({$urandom(), $urandom(), $urandom(), $urandom()})};
    return limit > 0 ? value % limit : 0;
  endfunction

  // a legal autocorrelation value: R0 at most 2^66 and at least each |R1| component
  function automatic cfi_acf_val_t random_value();
    cfi_acf_val_t v;
    cfi_wide_t r1_limit;
    int width = $urandom_range(3) == 0 ? ValueBits : 1 + $urandom_range(ValueBits - 1);
    v.r0 = random_below(cfi_wide_t'(1) <<< width);
    case ($urandom_range(15))
      0: v.r0 = ValueLimit;
      1: v.r0 = ValueLimit - 1;
      default: ;
    endcase
    r1_limit = (v.r0 < ValueLimit) ? v.r0 + 1 : ValueLimit;
    v.r1_re = random_below(r1_limit);
    v.r1_im = random_below(r1_limit);
    if ($urandom_range(7) == 0) v.r1_re = r1_limit - 1;
    if ($urandom_range(7) == 0) v.r1_im = r1_limit - 1;
    if ($urandom_range(1)) v.r1_re = -v.r1_re;
    if ($urandom_range(1)) v.r1_im = -v.r1_im;
    return v;
  endfunction

  // output sums as exact numbers, R0 unsigned and R1 signed
  function automatic bit sums_differ(cfi_sum_t seen, cfi_sum_val_t want);
    cfi_wide_t r0 = cfi_wide_t'({1'b0, seen.r0});
    cfi_wide_t r1_re = cfi_wide_t'(seen.r1_re);
    cfi_wide_t r1_im = cfi_wide_t'(seen.r1_im);
    return r0 != want.r0 || r1_re != want.r1_re || r1_im != want.r1_im || int'(seen.taps) != want.taps;
  endfunction

  // frame plan
  function automatic void add_frame(int ensemble, int gates, int beams, int groups, int axial, int lateral,
                                    int dropped_slot = -1, int abort_slot = -1, bit random_drops = 1'b1);
    frame_t f;
    f.ensemble = ensemble;
    f.gates = gates;
    f.beams = beams;
    f.groups = groups;
    f.axial = axial;
    f.lateral = lateral;
    for (int slot = 0; slot < groups; slot++) begin
      if (slot == abort_slot) begin
        f.slots.push_back(SlotAbort);
        break;
      end
      f.slots.push_back(slot == dropped_slot || (random_drops && $urandom_range(9) == 0 && groups > 1) ? SlotDropped
                                                                                                 : SlotGroup);
    end
    frames.push_back(f);
  endfunction

  function automatic int legal_beams(int ensemble, int gates, int beams);
    while (ensemble * gates * beams > GroupMax) beams--;
    return beams;
  endfunction

  function automatic void build_plan();
    // every kernel pair at short lines
    for (int lateral = 1; lateral <= LateralMax; lateral++) begin
      for (int axial = 1; axial <= AxialMax; axial++) begin
        int groups = 1 + $urandom_range(3);
        add_frame(4 + $urandom_range(12), GateMin, 1 + $urandom_range(3), groups, axial, lateral);
      end
    end

    // long lines, wide groups, one and many groups per frame
    add_frame(4, GateMax, 1, 1, 15, 3, -1, -1, 1'b0);
    add_frame(4, GateMax, 1, 3, 4, 2);
    add_frame(4, GateMax, 8, 1, 15, 3);
    add_frame(16, GateMin, 16, 1, 3, 3);
    add_frame(16, GateMin, 16, 4, 15, 2);
    add_frame(8, 300, 1, 5, 7, 3);

    // dropped slots at the first, a middle and the last slot
    add_frame(4, 40, 2, 5, 5, 3, 0);
    add_frame(4, 40, 2, 5, 6, 3, 2);
    add_frame(4, 40, 2, 5, 3, 2, 4);
    add_frame(4, 17, 1, 1, 3, 3, 0);
    add_frame(4, 33, 3, 3, 2, 2, 1);

    // aborts at the first slot, a middle slot and the last slot
    add_frame(4, 24, 2, 4, 5, 3, -1, 0);
    add_frame(4, 24, 2, 4, 5, 3, -1, 2);
    add_frame(4, 24, 2, 4, 4, 2, -1, 3);
    add_frame(4, 24, 2, 4, 4, 3, 1, 2);

    // commits between frames: long thin groups to short wide ones, and kernel changes
    add_frame(4, GateMax, 1, 2, 15, 3);
    add_frame(16, GateMin, 16, 2, 15, 1);
    add_frame(4, GateMax, 1, 1, 9, 3);
    add_frame(4, GateMax, 1, 1, 9, 1);
    add_frame(4, 200, 4, 2, 2, 3);
    add_frame(4, 100, 4, 2, 2, 2);
    add_frame(4, 100, 4, 2, 2, 3);
    add_frame(32, GateMin, 1, 1, 1, 1);
    add_frame(32, 500, 2, 1, 8, 3);

    // random frames
    for (int i = 0; i < 16; i++) begin
      int ensemble = EnsMin + $urandom_range(EnsMax - EnsMin);
      int gates = GateMin + $urandom_range(($urandom_range(3) == 0 ? GateMax : 128) - GateMin);
      int beams = legal_beams(ensemble, gates, 1 + $urandom_range(BeamMax - 1));
      add_frame(ensemble, gates, beams, 1 + $urandom_range(4), 1 + $urandom_range(AxialMax - 1),
                1 + $urandom_range(LateralMax - 1));
    end
  endfunction

  task automatic drive_frame(frame_t f, int index);
    int lines = f.groups * f.beams;
    cfi_acf_val_t values[][];
    bit line_valid[];
    cfi_sum_val_t sums[][];
    cfi_ctx_t slot_ctx[];
    cfi_ctx_t base;
    int slot_count = f.slots.size();

    values = new[lines];
    line_valid = new[lines];
    slot_ctx = new[f.groups];
    foreach (values[l]) begin
      values[l] = new[f.gates];
      line_valid[l] = 1'b0;
    end

    base = random_bits();
    base.cfg.ensemble = EnsW'(f.ensemble);
    base.cfg.gates = GateW'(f.gates);
    base.cfg.beams = BeamW'(f.beams);
    base.cfg.groups = SlotW'(f.groups);
    base.cfg.kernel_axial = AxialW'(f.axial);
    base.cfg.kernel_lateral = LateralW'(f.lateral);

    // contexts and values first, so the expected stream is ready before the first output
    for (int slot = 0; slot < slot_count; slot++) begin
      cfi_ctx_t ctx = base;
      ctx.slot = SlotW'(slot);
      ctx.first_slot = (slot == 0);
      ctx.last_slot = (slot == f.groups - 1) || f.slots[slot] == SlotAbort;
      ctx.dropped = f.slots[slot] != SlotGroup;
      ctx.aborted = f.slots[slot] == SlotAbort;
      slot_ctx[slot] = ctx;
      if (f.slots[slot] != SlotGroup) continue;
      for (int b = 0; b < f.beams; b++) begin
        int line = slot * f.beams + b;
        line_valid[line] = 1'b1;
        for (int g = 0; g < f.gates; g++) values[line][g] = random_value();
      end
    end

    // expected line stream of the frame, then its closing token
    model.run(f.gates, f.axial, f.lateral, lines, values, line_valid, sums);
    for (int l = 0; l < lines; l++) begin
      if (!line_valid[l]) continue;
      for (int g = 0; g < f.gates; g++) begin
        expected_t e;
        e.mark = '0;
        e.mark.first_gate = (g == 0);
        e.mark.last_gate = (g == f.gates - 1);
        e.line = LineW'(l);
        e.ctx = slot_ctx[l / f.beams];
        e.check_ctx = 1'b1;
        e.sum = sums[l][g];
        expected.push_back(e);
      end
    end
    begin
      expected_t e;
      e.mark = '0;
      e.mark.token = 1'b1;
      e.ctx = slot_ctx[slot_count - 1];
      e.check_ctx = 1'b1;
      expected.push_back(e);
    end

    // ensemble stream, at most one beat per E cycles as the autocorrelation delivers it
    for (int slot = 0; slot < slot_count; slot++) begin
      if (f.slots[slot] != SlotGroup) begin
        cfi_acf_beat_t beat = random_bits();
        beat.mark = '0;
        beat.mark.token = 1'b1;
        beat.ctx = slot_ctx[slot];
        drive_beat(beat, 1);
        continue;
      end
      for (int b = 0; b < f.beams; b++) begin
        int line = slot * f.beams + b;
        for (int g = 0; g < f.gates; g++) begin
          cfi_acf_beat_t beat = random_bits();
          beat.mark = '0;
          beat.mark.first_line = (b == 0);
          beat.mark.last_line = (b == f.beams - 1);
          beat.mark.first_gate = (g == 0);
          beat.mark.last_gate = (g == f.gates - 1);
          if (b == 0 && g == 0) beat.ctx = slot_ctx[slot];
          beat.acf.r0 = AcfW'(values[line][g].r0);
          beat.acf.r1_re = AcfW'(values[line][g].r1_re);
          beat.acf.r1_im = AcfW'(values[line][g].r1_im);
          drive_beat(beat, f.ensemble);
        end
      end
    end
  endtask

  // input stalls with the output always ready and input at one beat per E cycles
  task automatic drive_counted(int first, string label, int limit);
    drive_frame(frames[first], first);
    stall_cycles = 0;
    count_stalls = 1'b1;
    for (int i = first + 1; i < frames.size(); i++) drive_frame(frames[i], i);
    count_stalls = 1'b0;
    $display("spatial averaging: %s at full rate, %0d stall cycles, limit %0d", label, stall_cycles, limit);
    if (stall_cycles > limit) fail($sformatf("%s: %0d input stall cycles, limit %0d", label, stall_cycles, limit));
  endtask

  task automatic check_rate();
    int first;
    ready_percent = 100;
    gap_percent = 0;

    first = frames.size();
    repeat (3) add_frame(4, 64, 2, 1, 15, 3, -1, -1, 1'b0);
    drive_counted(first, "E=4 G=64 B=2 F=1 Ka=15 Kl=3", 0);

    first = frames.size();
    repeat (2) add_frame(4, 40, 1, 3, 15, 3, -1, -1, 1'b0);
    drive_counted(first, "E=4 G=40 B=1 F=3 Ka=15 Kl=3", 0);

    // a commit that lowers G may stall once, within 2 G_old + G_new + 128 cycles
    first = frames.size();
    add_frame(4, GateMax, 1, 1, 15, 3, -1, -1, 1'b0);
    repeat (2) add_frame(16, GateMin, 16, 1, 15, 3, -1, -1, 1'b0);
    drive_counted(first, "E=4 G=1024 B=1 to E=16 G=16 B=16", 2 * GateMax + GateMin + 128);
  endtask

  // monitor
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (m_valid_o && m_ready_i) begin
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail("output beat with nothing expected");
        end else begin
          automatic expected_t e = expected.pop_front();
          beats_out++;
          if (m_beat_o.mark !== e.mark)
            fail($sformatf("beat %0d: mark %b, expected %b (line %0d)", beats_out, m_beat_o.mark, e.mark, e.line));
          if (e.mark.token) begin
            frames_done++;
            // the closing token carries the context of the frame's last slot
            if (m_beat_o.ctx !== e.ctx)
              fail($sformatf("frame %0d: closing token context differs (aborted %b, expected %b)", frames_done,
                             m_beat_o.ctx.aborted, e.ctx.aborted));
            if (m_beat_o.sum !== '0 || m_beat_o.line !== '0)
              fail($sformatf("frame %0d: closing token carries sums or a line index", frames_done));
          end else begin
            if (m_beat_o.line !== e.line)
              fail($sformatf("beat %0d: line %0d, expected %0d", beats_out, m_beat_o.line, e.line));
            if (e.check_ctx && m_beat_o.ctx !== e.ctx)
              fail($sformatf("beat %0d: context of line %0d differs", beats_out, e.line));
            if (sums_differ(m_beat_o.sum, e.sum))
              fail($sformatf("line %0d gate %0d: sums (%0d, %0d, %0d) taps %0d, expected (%0d, %0d, %0d) taps %0d",
                             e.line, beats_out, m_beat_o.sum.r0, m_beat_o.sum.r1_re, m_beat_o.sum.r1_im,
                             m_beat_o.sum.taps, e.sum.r0, e.sum.r1_re, e.sum.r1_im, e.sum.taps));
          end
        end
      end
      if (count_stalls && s_valid_i && !s_ready_o) stall_cycles++;
      m_ready_i <= ($urandom_range(99) < ready_percent);
      if (expected.size() == 0) last_progress = cycle;
      if (cycle - last_progress > WatchdogCycles) begin
        $error("watchdog: no output for %0d cycles, %0d beats expected", WatchdogCycles, expected.size());
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    s_valid_i = 1'b0;
    s_beat_i = '0;
    m_ready_i = 1'b0;
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    build_plan();
    $display("spatial averaging: %0d frames", frames.size());
    foreach (frames[i]) begin
      case (i % 4)
        0: begin ready_percent = 100; gap_percent = 0; end
        1: begin ready_percent = 80; gap_percent = 20; end
        2: begin ready_percent = 100; gap_percent = 50; end
        default: begin ready_percent = 40; gap_percent = 0; end
      endcase
      drive_frame(frames[i], i);
    end

    check_rate();
    s_valid_i <= 1'b0;
    ready_percent = 100;
    while (expected.size() != 0) @(posedge clk_i);
    repeat (50) @(posedge clk_i);

    $display("spatial averaging: %0d frames closed, %0d beats checked, %0d cycles", frames_done, beats_out, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
