class cfi_system_model;

  cfi_model_regs regs;
  cfi_filter_model filter;
  cfi_model_output output_stage;

  // control
  bit enable;
  bit pending;
  cfi_cfg_t active;
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  longint unsigned counters[NumCounters];
  int counter_slack[NumCounters];
  int counter_below[NumCounters];
  longint counter_clear_cycle[NumCounters];
  logic [IrqW-1:0] irq_open;
  int coef_image[CoefPages][BasisMax][EnsMax];

  // ingest
  bit frame_open;
  int slot;
  bit in_group;
  int position;
  int group_size;
  int firing_size;
  int sample_i[];
  int sample_q[];
  cfi_model_frame frame;
  int frames_opened;
  longint slot_end_cycle[];
  longint drop_cycle;

  // page use: last edge on which a captured group certainly holds the page, and the records expected up to
  // the end of the last frame naming it (-1 while that frame is open)
  bit page_touched[CoefPages];
  longint page_hold_until[CoefPages];
  longint page_frame_end[CoefPages];
  bit page_frame_tail_good[CoefPages];
  longint records_observed;
  int coef_decided;
  int coef_undecided;
  longint page_undecided_cycles[CoefPages];
  longint page_undecided_run[CoefPages];
  longint page_undecided_longest[CoefPages];

  // clock edge of the current events, and the edge on which the legal flag still shows the old shadows
  longint cycle;
  longint stale_cycle;
  longint beat_cycle;
  longint enable_cycle;

  // set by the testbench once every expected write has been seen and every frame reported
  bit drained;

  // expectations
  cfi_exp_record_t records[$];
  cfi_exp_burst_t bursts[$];
  cfi_exp_record_t history[$];
  bit keep_history;
  cfi_model_event_t events[$];
  longint close_cycle;
  int frames_closed;
  int frames_aborted;
  int violations;

  // records and bursts expected up to the end of each frame closed since reset
  longint records_made;
  longint bursts_made;
  longint frame_records_end[$];
  longint frame_bursts_end[$];
  int frame_flash[$];
  bit frame_aborted[$];
  int frames_settled;
  bit verbose;

  function new(int addr_width);
    regs = new();
    filter = new();
    output_stage = new(addr_width);
    foreach (coef_image[p, k, n]) coef_image[p][k][n] = 0;
    sample_i = new[GroupMax];
    sample_q = new[GroupMax];
    verbose = 0;
    reset();
    if (cfi_model_selftest::run() != 0) violation("numeric self-test failed");
  endfunction

  // everything but the coefficient store
  function void reset();
    regs.reset();
    enable = 0;
    pending = 0;
    stale_cycle = -1;
    beat_cycle = -100;
    enable_cycle = -100;
    active = CfgReset;
    irq_status = '0;
    irq_enable = '0;
    foreach (counters[i]) counters[i] = 0;
    foreach (counter_slack[i]) counter_slack[i] = 0;
    foreach (counter_below[i]) counter_below[i] = 0;
    foreach (counter_clear_cycle[i]) counter_clear_cycle[i] = -1;
    irq_open = '0;
    drop_cycle = -100;
    frame_open = 0;
    slot = 0;
    in_group = 0;
    position = 0;
    frame = null;
    close_cycle = -10;
    records.delete();
    bursts.delete();
    records_made = 0;
    bursts_made = 0;
    frame_records_end.delete();
    frame_bursts_end.delete();
    frame_flash.delete();
    frame_aborted.delete();
    frames_settled = 0;
    records_observed = 0;
    drained = 1;
    foreach (page_touched[p]) begin
      page_touched[p] = 0;
      page_hold_until[p] = -100;
      page_frame_end[p] = -1;
      page_frame_tail_good[p] = 0;
    end
  endfunction

  function void set_drained();
    drained = 1;
    frames_settled = frame_records_end.size();
    foreach (page_touched[p]) page_touched[p] = 0;
  endfunction

  function void violation(string text);
    violations++;
    $error("model: %s", text);
  endfunction

  function void count(cfi_count_e which);
    if (counters[which] != 64'hFFFF_FFFF) counters[which]++;
  endfunction

  function void raise(cfi_irq_e bit_index);
    irq_status[bit_index] = 1'b1;
  endfunction

  function void note(cfi_event_e kind, int position = 0, bit zero_gap = 0);
    cfi_model_event_t event_value;
    event_value.kind = kind;
    event_value.position = position;
    event_value.size = group_size;
    event_value.slot = slot;
    event_value.groups = frame == null ? 0 : int'(frame.cfg.groups);
    event_value.zero_gap = zero_gap;
    if (events.size() < 4096) events.push_back(event_value);
  endfunction

  function cfi_cfg_t shadow_cfg();
    return regs.cfg();
  endfunction

  function void apply_commit();
    active = regs.cfg();
    pending = 0;
    if (verbose) $display("model: commit applied, %s", cfi_cfg_string(active));
  endfunction

  // pending request against the registered legal flag
  function void check_pending();
    if (!pending) return;
    if (!cfi_cfg_legal(regs.cfg())) begin
      pending = 0;
      raise(IrqConfig);
      note(EventCommitRefused);
      if (verbose) $display("model: commit refused, %s", cfi_cfg_string(regs.cfg()));
    end else if (!enable) begin
      apply_commit();
      note(EventCommitIdle);
    end
  endfunction

  // framing
  function void open_frame();
    bit zero_gap;
    zero_gap = cycle - close_cycle <= 1;
    if (pending && cycle > stale_cycle) begin
      apply_commit();
      note(EventCommitBoundary, 0, zero_gap);
    end
    frame = new(active, frames_opened);
    slot_end_cycle = new[int'(active.groups)];
    foreach (slot_end_cycle[i]) slot_end_cycle[i] = cycle;
    page_touched[active.page] = 1;
    page_frame_end[active.page] = -1;
    frames_opened++;
    frame_open = 1;
    slot = 0;
    note(EventFrameOpen, 0, zero_gap);
    if (verbose) $display("model: frame %0d opened, %s", frame.index, cfi_cfg_string(active));
  endfunction

  function void close_frame(bit aborted);
    int flash_lines;
    int first;
    int first_burst;
    int beams;
    bit tail_good;
    frame.aborted = aborted;
    first = records.size();
    first_burst = bursts.size();
    output_stage.close(frame, records, bursts, flash_lines);
    records_made += records.size() - first;
    bursts_made += bursts.size() - first_burst;
    frame_records_end.push_back(records_made);
    frame_bursts_end.push_back(bursts_made);
    frame_flash.push_back(flash_lines);
    frame_aborted.push_back(aborted);
    if (keep_history) for (int i = first; i < records.size(); i++) history.push_back(records[i]);
    repeat (flash_lines) count(CountFlash);

    // a flash line of a group that ended before the last FLASH_LINES clear may have been counted before it
    beams = int'(frame.cfg.beams);
    for (int i = first; i < records.size(); i++)
      if (records[i].gate == 0 && records[i].data[31] &&
          slot_end_cycle[records[i].line / beams] < counter_clear_cycle[CountFlash])
        counter_below[CountFlash]++;

    // the last group of the frame left the filter once the frame's last record is written, if it has one
    tail_good = !aborted && records.size() > first &&
        records[records.size() - 1].line / beams == int'(frame.cfg.groups) - 1;
    page_frame_end[frame.cfg.page] = records_made;
    page_frame_tail_good[frame.cfg.page] = tail_good;
    count(CountFrames);
    raise(IrqDone);
    if (aborted) begin
      raise(IrqAborted);
      frames_aborted++;
    end
    frames_closed++;
    if (verbose) $display("model: frame %0d closed%s", frame.index, aborted ? " by abort" : "");
    frame_open = 0;
    slot = 0;
    close_cycle = cycle;
  endfunction

  function void end_slot();
    slot_end_cycle[slot] = cycle;
    slot++;
    if (slot == int'(frame.cfg.groups)) close_frame(0);
  endfunction

  function void start_group(logic [31:0] tdata);
    if (!frame_open) open_frame();
    firing_size = int'(frame.cfg.gates) * int'(frame.cfg.beams);
    group_size = int'(frame.cfg.ensemble) * firing_size;
    in_group = 1;
    position = 0;
    store(tdata);
  endfunction

  function void store(logic [31:0] tdata);
    sample_i[position] = int'($signed(tdata[15:0]));
    sample_q[position] = int'($signed(tdata[31:16]));
    position++;
    if (position == group_size) complete_group();
  endfunction

  function void drop_group();
    count(CountDropped);
    raise(IrqDropped);
    drop_cycle = cycle;
    hold_page(cycle);
    in_group = 0;
    if (verbose) $display("model: group in slot %0d dropped at beat %0d", slot, position);
    end_slot();
  endfunction

  // corner turn: beam outer, gate middle, firing inner
  function void complete_group();
    cfi_cfg_t cfg;
    int ensemble;
    int gates;
    int beams;
    cfg = frame.cfg;
    ensemble = int'(cfg.ensemble);
    gates = int'(cfg.gates);
    beams = int'(cfg.beams);
    for (int beam = 0; beam < beams; beam++) begin
      int line;
      line = slot * beams + beam;
      frame.lines[line] = new[gates];
      frame.line_valid[line] = 1;
      for (int gate = 0; gate < gates; gate++) begin
        int xi[];
        int xq[];
        int yi[];
        int yq[];
        cfi_wide_t r0;
        cfi_wide_t r1_re;
        cfi_wide_t r1_im;
        xi = new[ensemble];
        xq = new[ensemble];
        for (int e = 0; e < ensemble; e++) begin
          xi[e] = sample_i[e * firing_size + gate * beams + beam];
          xq[e] = sample_q[e * firing_size + gate * beams + beam];
        end
        filter.run(ensemble, int'(cfg.order), int'(cfg.page), xi, xq, yi, yq);
        cfi_acf_model::run(ensemble, yi, yq, r0, r1_re, r1_im);
        frame.lines[line][gate] = '{r0: r0, r1_re: r1_re, r1_im: r1_im};
      end
    end
    count(CountAccepted);
    note(EventAccepted, position);
    hold_page(cycle + group_size - 1);
    in_group = 0;
    if (verbose) $display("model: group in slot %0d of frame %0d accepted", slot, frame.index);
    end_slot();
  endfunction

  function void beat(logic [1:0] tuser, logic [31:0] tdata);
    drained = 0;
    beat_cycle = cycle;
    if (!enable) begin
      violation("beat accepted while ENABLE is 0");
      return;
    end
    if (tuser[1]) begin
      if (in_group) begin
        note(EventCutShort, position);
        drop_group();
      end
      start_group(tdata);
    end else if (!in_group) begin
      note(EventDiscarded);
      count(CountDiscarded);
    end else if (tuser[0] != (position % firing_size == 0)) begin
      note(tuser[0] ? EventEarlyFiring : EventMissingFiring, position);
      drop_group();
      count(CountDiscarded);
    end else begin
      store(tdata);
    end
  endfunction

  function void abort();
    if (!frame_open) return;
    note(in_group ? EventAbortPartial : EventAbortBetween, position);
    if (in_group) begin
      count(CountDropped);
      raise(IrqDropped);
      drop_cycle = cycle;
      hold_page(cycle);
      in_group = 0;
    end
    close_frame(1);
  endfunction

  // The corner turn hands a bank to the reader only after the group's last beat, and the reader takes one
  // sample a cycle, so a well-formed group holds its page for at least its own length after that beat.
  // A dropped group is only known to hold it up to the edge that drops it.
  function void hold_page(longint last_edge);
    if (last_edge > page_hold_until[frame.cfg.page]) page_hold_until[frame.cfg.page] = last_edge;
  endfunction

  // 1 in use, 0 free, -1 not decided at this level
  function int page_in_use(int page);
    if (enable && int'(active.page) == page) return 1;
    if (enable && pending && int'(regs.cfg().page) == page) return 1;
    if (in_group && int'(frame.cfg.page) == page) return 1;
    if (cycle <= page_hold_until[page]) return 1;
    if (drained || !page_touched[page]) return 0;

    // records leave the writer in order behind the filter, so a record of a later frame, or the last
    // record of a frame that ends in a well-formed group, shows every group of the frame out of the filter
    if (page_frame_end[page] >= 0 && (records_observed > page_frame_end[page] ||
        (records_observed == page_frame_end[page] && page_frame_tail_good[page]))) return 0;
    return -1;
  endfunction

  // cycles on which a page is neither certainly in use nor certainly free
  function void track_pages();
    for (int page = 0; page < CoefPages; page++) begin
      if (page_in_use(page) < 0) begin
        page_undecided_cycles[page]++;
        page_undecided_run[page]++;
        if (page_undecided_run[page] > page_undecided_longest[page])
          page_undecided_longest[page] = page_undecided_run[page];
      end else begin
        page_undecided_run[page] = 0;
      end
    end
  endfunction

  static function bit is_counter(int offset);
    return offset >= RegGroupsAccepted && offset <= RegAxiErrors;
  endfunction

  // coefficient window decode, -1 when the address is outside it
  static function int coef_decode(int offset, output int page, output int k, output int n);
    int inside_page;
    if (offset < RegCoefBase) return -1;
    page = (offset - RegCoefBase) / RegCoefPageStride;
    inside_page = (offset - RegCoefBase) % RegCoefPageStride;
    k = inside_page / RegCoefVectorStride;
    n = (inside_page % RegCoefVectorStride) / 4;
    if (page >= CoefPages || k >= BasisMax) return -1;
    return 1;
  endfunction

  // returns the expected PSLVERR, or -1 where the specification leaves it open
  function int apb_write(int addr, logic [31:0] data, logic [3:0] strb, bit observed_slverr);
    int offset;
    int page;
    int k;
    int n;
    offset = addr & ~3;
    if (offset == RegControl) begin
      if (strb[0]) begin
        if (enable != data[CtrlEnableBit]) enable_cycle = cycle;
        if (enable && !data[CtrlEnableBit]) begin
          abort();
          enable = 0;
          drained = 0;
        end else if (!enable && data[CtrlEnableBit]) begin
          enable = 1;
          frame_open = 0;
          slot = 0;
          in_group = 0;
        end
        if (data[CtrlCommitBit]) pending = 1;
      end
      check_pending();
      return 0;
    end
    // status bits are set a few cycles after their event, and DONE only when the writer is through, so the
    // testbench leaves a bit open after a W1C under traffic while its event may still be on the way
    if (offset == RegIrqStatus) begin
      if (strb[0]) irq_status &= ~data[IrqW-1:0];
      return 0;
    end
    if (offset == RegIrqEnable) begin
      if (strb[0]) irq_enable = data[IrqW-1:0];
      return 0;
    end
    if (cfi_model_regs::is_shadow(offset)) begin
      regs.write(offset, data, strb);
      stale_cycle = cycle + 1;
      check_pending();
      return 0;
    end
    // the specification gives no latency from a port event to its counter, so a clear under traffic
    // leaves an input-side count open by a few events; the testbench bounds the output-side counts
    if (is_counter(offset)) begin
      int index;
      index = (offset - RegGroupsAccepted) / 4;
      counters[index] = 0;
      counter_below[index] = 0;
      counter_slack[index] = !drained && index < CountFrames ? 4 : 0;
      counter_clear_cycle[index] = cycle;
      return 0;
    end
    if (offset == RegId || offset == RegStatus) return 0;
    if (coef_decode(offset, page, k, n) > 0) begin
      int in_use;
      bit refused;
      in_use = page_in_use(page);
      if (in_use < 0) coef_undecided++;
      else coef_decided++;
      refused = in_use < 0 ? observed_slverr : in_use[0];
      if (refused) begin
        raise(IrqCoef);
      end else begin
        logic [CoefW-1:0] value;
        value = CoefW'(coef_image[page][k][n]);
        for (int lane = 0; lane < CoefW / 8; lane++) if (strb[lane]) value[8*lane+:8] = data[8*lane+:8];
        coef_image[page][k][n] = int'(value);
        filter.write_coef(page, k, n, int'(value));
      end
      return in_use;
    end
    return 1;
  endfunction

  // expected read data and the mask of bits the model can vouch for at this point
  function logic [31:0] read_expect(int addr, output logic [31:0] mask, output bit slverr);
    int offset;
    int page;
    int k;
    int n;
    logic [31:0] value;
    offset = addr & ~3;
    slverr = 0;
    mask = 32'hFFFF_FFFF;
    value = '0;
    if (offset == RegId) return BlockId;
    if (offset == RegControl) begin
      value[CtrlEnableBit] = enable;
      value[CtrlCommitBit] = pending;
      return value;
    end
    if (offset == RegStatus) begin
      int use0;
      int use1;
      value[StatusEnabledBit] = enable;
      value[StatusCommitBit] = pending;
      value[StatusFrameBit] = frame_open;

      // the frame bit follows the ingest by a few cycles
      if (cycle - beat_cycle < 8 || cycle - enable_cycle < 8) mask[StatusFrameBit] = 0;
      use0 = page_in_use(0);
      use1 = page_in_use(1);
      value[3] = use0 > 0;
      value[4] = use1 > 0;
      if (use0 < 0) mask[3] = 0;
      if (use1 < 0) mask[4] = 0;
      return value;
    end
    if (offset == RegIrqStatus) begin
      value[IrqW-1:0] = irq_status;
      if (!drained) mask = 32'hFFFF_FFFF & ~32'h0000_0027;
      mask[IrqW-1:0] = mask[IrqW-1:0] & ~irq_open;
      return value;
    end
    if (offset == RegIrqEnable) return 32'(irq_enable);
    if (cfi_model_regs::is_shadow(offset)) return regs.read(offset);
    if (is_counter(offset)) begin
      if (!drained) mask = '0;
      return counters[(offset - RegGroupsAccepted) / 4][31:0];
    end
    if (coef_decode(offset, page, k, n) > 0) return '0;
    slverr = 1;
    return '0;
  endfunction

  function void b_response(logic [1:0] resp);
    if (resp != RespOkay) begin
      count(CountAxi);
      raise(IrqAxi);
    end
  endfunction

  function logic irq_done();
    return irq_status[IrqDone] & irq_enable[IrqDone];
  endfunction

  function logic irq_error();
    return |(irq_status & irq_enable & IrqErrorMask);
  endfunction

endclass
