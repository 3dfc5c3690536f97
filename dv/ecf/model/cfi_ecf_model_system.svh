// The whole block at the transaction level. The testbench feeds the events of one clock edge after calling
// at(edge), in this order: APB read, accepted input beat, APB write, output valid, output beat taken. A read
// answers from the state before the edge; every other event changes the state on the edge.
class cfi_ecf_model;

  // cycles within which counters, interrupt status, STATUS[2] and STATUS[5] follow their port event
  int lag;

  // edges after a drop on which the dropped block still holds its start page: after the beat that drops
  // it, or after the write that clears ENABLE
  localparam int BeatDropEdges = 1;
  localparam int EnableDropEdges = 2;

  cfi_ecf_model_regs regs;

  // control
  bit enable;
  bit pending;
  longint pending_since;
  longint stale_edge;
  cfi_ecf_cfg_t active;
  logic [IrqW-1:0] irq_enable;
  longint irq_enable_cycle;
  cfi_ecf_lag_count irq_bits[IrqW];
  cfi_ecf_lag_count counters[NumCounters];
  cfi_ecf_lag_level open_level;
  cfi_ecf_lag_level busy_level;

  // start-basis store, with the bytes written since power-up
  logic [31:0] start_store[Pages][VectorsMax][FramesMax];
  logic [3:0] start_written[Pages][VectorsMax][FramesMax];

  // ingest
  bit open;
  int position;
  cfi_ecf_exp_block building;
  int blocks_opened;
  int blocks_completed;
  longint drop_edge[Pages];
  int drop_edges[Pages];

  // ENABLE low intervals since reset: cleared on edge low_from[i], set again on edge low_to[i] (-1 while low)
  longint low_from[$];
  longint low_to[$];

  // stop report after ENABLE is cleared
  bit stop_waiting;
  longint stop_event_edge;

  // complete blocks not yet fully output, and the last one that was
  cfi_ecf_exp_block blocks[$];
  cfi_ecf_exp_block last_out;
  cfi_ecf_exp_block previous;
  int mismatches;

  longint cycle;
  longint advanced;
  int violations;
  bit verbose;
  cfi_ecf_event_t events[$];

  function new(int lag = 8);
    this.lag = lag;
    regs = new();
    foreach (irq_bits[i]) irq_bits[i] = new(lag, 1);
    foreach (counters[i]) counters[i] = new(lag);
    foreach (start_written[p, j, n]) begin
      start_store[p][j][n] = 'x;
      start_written[p][j][n] = '0;
    end
    verbose = 0;
    violations = 0;
    mismatches = 0;
    cycle = 0;
    reset();
  endfunction

  // rst_ni asserted; the start-basis store keeps its contents
  function void reset();
    regs.reset();
    enable = 0;
    pending = 0;
    pending_since = -1;
    stale_edge = -1;
    active = CfgReset;
    irq_enable = '0;
    irq_enable_cycle = -1000;
    foreach (irq_bits[i]) irq_bits[i].clear_all();
    foreach (counters[i]) counters[i].clear_all();
    open_level = new(lag);
    busy_level = new(lag);
    open = 0;
    position = 0;
    building = null;
    blocks_opened = 0;
    blocks_completed = 0;
    foreach (drop_edge[p]) begin
      drop_edge[p] = -1000;
      drop_edges[p] = 0;
    end
    low_from.delete();
    low_to.delete();
    low_from.push_back(cycle);
    low_to.push_back(-1);
    stop_waiting = 0;
    stop_event_edge = -1;
    blocks.delete();
    last_out = null;
    previous = null;
    advanced = cycle;
  endfunction

  function void violation(string text);
    violations++;
    $error("ecf model: %s", text);
  endfunction

  function void note(cfi_ecf_event_e kind, int position = 0);
    cfi_ecf_event_t entry;
    entry.kind = kind;
    entry.cycle = cycle;
    entry.position = position;
    if (events.size() < 4096) events.push_back(entry);
  endfunction

  // the events that follow belong to clock edge edge_cycle
  function void at(longint edge_cycle);
    cycle = edge_cycle;
    advance_to(edge_cycle - 1);
  endfunction

  // control

  // a pending request is decided on every edge after it is written, except on the edge after a shadow write
  function void evaluate_pending(longint edge_cycle, bit block_start);
    if (!pending || edge_cycle <= pending_since || edge_cycle == stale_edge) return;
    if (!cfi_ecf_cfg_legal(regs.cfg())) begin
      pending = 0;
      irq_bits[IrqConfig].event_at(edge_cycle);
      note(EcfEventCommitRefused);
      if (verbose) $display("ecf model: commit refused, %s", cfi_ecf_cfg_string(regs.cfg()));
    end else if (!enable || block_start) begin
      active = regs.cfg();
      pending = 0;
      note(block_start ? EcfEventCommitBlock : EcfEventCommitIdle);
      if (verbose) $display("ecf model: commit applied, %s", cfi_ecf_cfg_string(active));
    end
  endfunction

  // edges up to edge_cycle that carry no event; the state is constant between events
  function void advance_to(longint edge_cycle);
    longint first;
    if (edge_cycle <= advanced) return;
    if (pending) begin
      first = advanced + 1;
      if (first <= pending_since) first = pending_since + 1;
      if (first == stale_edge) first++;
      if (first <= edge_cycle) evaluate_pending(first, 0);
    end
    advanced = edge_cycle;
  endfunction

  function void update_busy();
    busy_level.update(open || blocks.size() > 0, cycle);
    open_level.update(open, cycle);
    if (stop_waiting && !enable && !open && blocks.size() == 0) begin
      stop_waiting = 0;
      stop_event_edge = cycle + 1;
      irq_bits[IrqStopped].event_at(stop_event_edge);
    end
  endfunction

  function void set_enable(bit value);
    if (value == enable) return;
    if (!value) begin
      if (open) drop_block(EcfEventEnableDrop);
      enable = 0;
      low_from.push_back(cycle);
      low_to.push_back(-1);
      stop_waiting = 1;
      stop_event_edge = -1;
    end else begin
      enable = 1;
      low_to[low_to.size() - 1] = cycle;
      open = 0;

      // setting ENABLE before the pipeline empties cancels the stop report, and a report still in flight
      // may or may not land
      stop_waiting = 0;
      if (stop_event_edge >= 0 && cycle <= stop_event_edge + lag) irq_bits[IrqStopped].doubt_from(stop_event_edge);
    end
    update_busy();
  endfunction

  // ingest

  function void stray(cfi_ecf_event_e kind = EcfEventStray);
    counters[CountStray].event_at(cycle);
    note(kind, position);
  endfunction

  function void drop_block(cfi_ecf_event_e kind);
    counters[CountDropped].event_at(cycle);
    irq_bits[IrqDropped].event_at(cycle);
    drop_edge[building.cfg.start_page] = cycle;
    drop_edges[building.cfg.start_page] = kind == EcfEventEnableDrop ? EnableDropEdges : BeatDropEdges;
    note(kind, position);
    if (verbose) $display("ecf model: block %0d dropped at beat %0d", building.index, position);
    open = 0;
    building = null;
  endfunction

  function void open_block(logic [31:0] tdata);
    cfi_ecf_exp_block block;
    int page;
    block = new(blocks_completed, active, cycle);
    block.xi = new[int'(active.frames) * int'(active.pixels)];
    block.xq = new[int'(active.frames) * int'(active.pixels)];
    page = int'(active.start_page);
    for (int n = 0; n < FramesMax; n++) begin
      for (int j = 0; j < VectorsMax; j++) begin
        block.start_rows[n][StartWordW*j+:StartWordW] = start_store[page][j][n];
        if (j < int'(active.vectors) && n < int'(active.frames) && start_written[page][j][n] != 4'hF)
          block.start_known = 0;
      end
    end
    building = block;
    open = 1;
    position = 0;
    blocks_opened++;
    note(EcfEventBlockOpen);
    if (verbose) $display("ecf model: block opened, %s", cfi_ecf_cfg_string(active));
    store(tdata);
  endfunction

  function void store(logic [31:0] tdata);
    building.xi[position] = int'($signed(tdata[15:0]));
    building.xq[position] = int'($signed(tdata[31:16]));
    position++;
    if (position == building.beats_total()) begin
      building.complete_cycle = cycle;
      building.index = blocks_completed;
      blocks_completed++;
      blocks.push_back(building);
      note(EcfEventBlockComplete, position);
      if (verbose) $display("ecf model: block %0d complete", building.index);
      building = null;
      open = 0;
    end
  endfunction

  // accepted input beat
  function void in_beat(logic [TuserInW-1:0] tuser, logic [31:0] tdata);
    if (!enable) begin
      advance_to(cycle);
      stray();
    end else if (tuser[TuserBlockBit]) begin
      if (open) drop_block(EcfEventCutShort);
      evaluate_pending(cycle, 1);
      advanced = cycle;
      open_block(tdata);
    end else begin
      advance_to(cycle);
      if (!open) begin
        stray();
      end else if (tuser[TuserFrameBit] != (position % int'(building.cfg.pixels) == 0)) begin
        drop_block(tuser[TuserFrameBit] ? EcfEventEarlyFrame : EcfEventMissingFrame);
        stray();
      end else begin
        store(tdata);
      end
    end
    update_busy();
  endfunction

  // start pages

  // 1 in page_use, 0 free, -1 not decided by port events, for an access that ends on edge edge_cycle
  function int page_in_use(int page, longint edge_cycle);
    int result;
    result = 0;
    if (enable && int'(active.start_page) == page) return 1;
    if (enable && pending && int'(regs.cfg().start_page) == page) return 1;
    if (open && int'(building.cfg.start_page) == page) return 1;
    if (edge_cycle >= drop_edge[page] && edge_cycle <= drop_edge[page] + drop_edges[page]) return 1;

    // a complete block holds its page up to and including the edge that publishes its basis, which is after
    // the corner turn has read the block and before its first output beat
    foreach (blocks[i]) begin
      if (int'(blocks[i].cfg.start_page) != page) continue;
      if (blocks[i].first_out_cycle >= 0 && blocks[i].first_out_cycle < edge_cycle) continue;
      if (edge_cycle <= blocks[i].publish_earliest()) return 1;
      result = -1;
    end
    return result;
  endfunction

  // start-basis window decode, 0 outside it
  static function bit start_decode(int offset, output int page, output int vector, output int element);
    int within_page;
    if (offset < int'(RegStartBase)) return 0;
    within_page = offset - int'(RegStartBase);
    page = within_page / int'(RegStartPageStride);
    vector = (within_page % int'(RegStartPageStride)) / int'(RegStartVectorStride);
    element = (within_page % int'(RegStartVectorStride)) / 4;
    return page < Pages;
  endfunction

  static function bit is_counter(int offset);
    return offset >= int'(RegBlocksDone) && offset <= int'(RegSaturated) && offset % 4 == 0;
  endfunction

  static function bit is_ritz(int offset);
    return offset >= int'(RegRitzBase) && offset < int'(RegRitzBase) + 4 * VectorsMax;
  endfunction

  // APB write ending on the current edge; returns the expected PSLVERR, or -1 where port events do not decide
  // it, in which case observed_slverr says what happened
  function int apb_write(int addr, logic [31:0] data, logic [3:0] strb, bit observed_slverr = 0);
    int offset;
    int page;
    int vector;
    int element;
    advance_to(cycle);
    offset = addr & 12'hFFC;
    if (offset == int'(RegControl)) begin
      if (strb[0]) begin
        set_enable(data[CtrlEnableBit]);
        if (data[CtrlCommitBit]) begin
          pending = 1;
          pending_since = cycle;
        end
      end
      return 0;
    end
    if (offset == int'(RegIrqStatus)) begin
      if (strb[0]) for (int i = 0; i < IrqW; i++) if (data[i]) irq_bits[i].clear_at(cycle);
      return 0;
    end
    if (offset == int'(RegIrqEnable)) begin
      if (strb[0]) begin
        irq_enable = data[IrqW-1:0];
        irq_enable_cycle = cycle;
      end
      return 0;
    end
    if (cfi_ecf_model_regs::is_shadow(offset)) begin
      regs.write(offset, data, strb);
      stale_edge = cycle + 1;
      return 0;
    end
    if (is_counter(offset)) begin
      counters[(offset - int'(RegBlocksDone)) / 4].clear_at(cycle);
      return 0;
    end
    if (offset == int'(RegId) || offset == int'(RegStatus) || offset == int'(RegLastBlock) ||
        is_ritz(offset))
      return 0;
    if (start_decode(offset, page, vector, element)) begin
      int in_use;
      bit refused;
      in_use = page_in_use(page, cycle);
      refused = in_use < 0 ? observed_slverr : in_use[0];
      if (refused) begin
        irq_bits[IrqBasis].event_at(cycle);
        note(EcfEventBasisRefused);
      end else begin
        for (int lane = 0; lane < 4; lane++) begin
          if (strb[lane]) begin
            start_store[page][vector][element][8*lane+:8] = data[8*lane+:8];
            start_written[page][vector][element][lane] = 1'b1;
          end
        end
      end
      return in_use;
    end
    return 1;
  endfunction

  // value of a lagged count as a read answer
  function cfi_ecf_read_t count_read(cfi_ecf_lag_count count);
    cfi_ecf_read_t answer;
    longint unsigned low;
    longint unsigned high;
    count.range(cycle - 1, low, high);
    answer.slverr = 0;
    answer.ranged = low != high;
    answer.low = low;
    answer.high = high;
    answer.data = low[31:0];
    answer.mask = low == high ? 32'hFFFF_FFFF : 32'h0;
    return answer;
  endfunction

  // 1 or 0 when decided, -1 otherwise
  function int irq_bit(int index);
    longint unsigned low;
    longint unsigned high;
    irq_bits[index].range(cycle - 1, low, high);
    if (low > 0) return 1;
    if (high == 0) return 0;
    return -1;
  endfunction

  // warm-valid flag seen after edge cycle - 1; 1, 0 or -1
  function int warm_flag_read();
    longint edge_cycle;
    cfi_ecf_exp_block last;
    edge_cycle = cycle - 1;
    if (!enable && low_from.size() > 0 && low_from[$] < edge_cycle) return 0;
    foreach (blocks[i])
      if (blocks[i].first_out_cycle < 0 && edge_cycle >= blocks[i].publish_earliest())
        return -1;
    last = null;
    foreach (blocks[i]) if (blocks[i].first_out_cycle >= 0 && blocks[i].first_out_cycle <= edge_cycle) last = blocks[i];
    if (last == null) last = last_out;
    if (last == null) return 0;
    return enable_through(last.publish_earliest(), last.first_out_cycle - 1, edge_cycle);
  endfunction

  // ENABLE stayed 1 from a publication somewhere in [earliest, latest] up to edge limit_edge: 1, 0 or -1
  function int enable_through(longint earliest, longint latest, longint limit_edge);
    int result;
    result = 1;
    foreach (low_from[i]) begin
      longint first_low;
      longint last_low;
      first_low = low_from[i] + 1;
      last_low = low_to[i] < 0 ? limit_edge : low_to[i];
      if (last_low > limit_edge) last_low = limit_edge;
      if (last_low < first_low || last_low < earliest) continue;
      if (last_low >= latest) return 0;
      result = -1;
    end
    return result;
  endfunction

  // expected read answer for an access ending on the current edge
  function cfi_ecf_read_t apb_read(int addr);
    cfi_ecf_read_t answer;
    int offset;
    int page;
    int vector;
    int element;
    answer.data = '0;
    answer.mask = 32'hFFFF_FFFF;
    answer.ranged = 0;
    answer.low = 0;
    answer.high = 0;
    answer.slverr = 0;
    offset = addr & 12'hFFC;
    if (offset == int'(RegId)) begin
      answer.data = BlockId;
    end else if (offset == int'(RegControl)) begin
      answer.data[CtrlEnableBit] = enable;
      answer.data[CtrlCommitBit] = pending;
    end else if (offset == int'(RegStatus)) begin
      bit level;
      int page_use;
      int warm;
      answer.data[StatusEnabledBit] = enable;
      answer.data[StatusCommitBit] = pending;
      if (!open_level.known(cycle - 1, level)) answer.mask[StatusBlockOpenBit] = 0;
      answer.data[StatusBlockOpenBit] = level;
      for (int p = 0; p < Pages; p++) begin
        page_use = page_in_use(p, cycle);
        answer.data[StatusPageLsb+p] = page_use > 0;
        if (page_use < 0) answer.mask[StatusPageLsb+p] = 0;
      end
      if (!busy_level.known(cycle - 1, level)) answer.mask[StatusBusyBit] = 0;
      answer.data[StatusBusyBit] = level;
      warm = warm_flag_read();
      answer.data[StatusWarmBit] = warm > 0;
      if (warm < 0) answer.mask[StatusWarmBit] = 0;
    end else if (offset == int'(RegIrqStatus)) begin
      for (int i = 0; i < IrqW; i++) begin
        int value;
        value = irq_bit(i);
        answer.data[i] = value > 0;
        if (value < 0) answer.mask[i] = 0;
      end
    end else if (offset == int'(RegIrqEnable)) begin
      answer.data[IrqW-1:0] = irq_enable;
    end else if (cfi_ecf_model_regs::is_shadow(offset)) begin
      answer.data = regs.read(offset);
    end else if (offset == int'(RegLastBlock) || is_ritz(offset)) begin
      last_block_read(offset, answer.data, answer.mask);
    end else if (is_counter(offset)) begin
      answer = count_read(counters[(offset - int'(RegBlocksDone)) / 4]);
    end else if (start_decode(offset, page, vector, element)) begin
      answer.data = start_store[page][vector][element];
      for (int lane = 0; lane < 4; lane++)
        if (!start_written[page][vector][element][lane]) answer.mask[8*lane+:8] = '0;
    end else begin
      answer.slverr = 1;
    end
    return answer;
  endfunction

  // LAST_BLOCK and RITZ from the last certainly published block; undecided while a later one may publish
  function void last_block_read(int offset, output logic [31:0] data, output logic [31:0] mask);
    cfi_ecf_exp_block last;
    logic [31:0] other;
    data = '0;
    mask = 32'hFFFF_FFFF;
    foreach (blocks[i]) begin
      if (blocks[i].first_out_cycle < 0 && cycle - 1 >= blocks[i].publish_earliest()) begin
        mask = '0;
        return;
      end
    end
    last = null;
    foreach (blocks[i]) if (blocks[i].first_out_cycle >= 0 && blocks[i].first_out_cycle <= cycle - 1) last = blocks[i];
    if (last == null) last = last_out;
    if (last == null) return;
    if (!last.data_known) begin
      mask = '0;
      return;
    end
    foreach (last.results[r]) begin
      other = last_block_word(last.results[r], offset);
      if (r == 0) data = other;
      else mask &= ~(data ^ other);
    end
  endfunction

  static function logic [31:0] last_block_word(cfi_ecf_block_result result, int offset);
    logic [31:0] word;
    word = '0;
    if (offset == int'(RegLastBlock)) begin
      word[LastRankLsb+:RankW] = result.status.rank;
      word[LastZeroLsb+:VectorsW] = result.status.zero_columns;
      word[LastExpLsb+:ExpW] = result.status.exponent;
      word[LastValidBit] = 1'b1;
    end else begin
      word[RitzW-1:0] = result.ritz[(offset - int'(RegRitzBase)) / 4];
    end
    return word;
  endfunction

  // 1 or 0 when a bit is decided after both edges, -1 otherwise
  function int irq_bit_between(int index, longint first_edge, longint last_edge);
    longint unsigned low;
    longint unsigned high;
    longint unsigned low_late;
    longint unsigned high_late;
    irq_bits[index].range(first_edge, low, high);
    irq_bits[index].range(last_edge, low_late, high_late);
    if (low > 0 && low_late > 0) return 1;
    if (high == 0 && high_late == 0) return 0;
    return -1;
  endfunction

  // interrupt lines sampled on the current edge, -1 where not decided; they are registered from IRQ_STATUS,
  // so the status after either of the two edges before may be the one they show
  function void irq_expect(output int done, output int error);
    int line_bits[IrqW];
    bit any_one;
    bit any_open;
    foreach (line_bits[i]) line_bits[i] = irq_enable[i] ? irq_bit_between(i, cycle - 2, cycle - 1) : 0;
    any_one = 0;
    any_open = 0;
    for (int i = 0; i < IrqW; i++) if (IrqDoneMask[i]) begin
      any_one |= line_bits[i] > 0;
      any_open |= line_bits[i] < 0;
    end
    done = any_one ? 1 : any_open ? -1 : 0;
    any_one = 0;
    any_open = 0;
    for (int i = 0; i < IrqW; i++) if (IrqErrorMask[i]) begin
      any_one |= line_bits[i] > 0;
      any_open |= line_bits[i] < 0;
    end
    error = any_one ? 1 : any_open ? -1 : 0;
    if (cycle - irq_enable_cycle <= 2) begin
      done = -1;
      error = -1;
    end
  endfunction

  // output

  // warm-valid flag in the first cycle of block's solve, after previous was published: 1, 0 or -1. The
  // publication lies between publish_earliest and the first output beat, and the solve starts after the
  // corner turn has read the block; an ENABLE low cycle between the two clears the flag.
  function int flag_at_start(cfi_ecf_exp_block previous, cfi_ecf_exp_block block);
    longint publish_first;
    longint publish_last;
    longint start_first;
    longint start_last;
    int result;
    publish_first = previous.publish_earliest();
    publish_last = previous.first_out_cycle - 1;
    start_first = block.complete_cycle + block.beats_total() + 1;
    start_last = block.first_out_cycle - 1;
    result = 1;
    foreach (low_from[i]) begin
      longint first_low;
      longint last_low;
      first_low = low_from[i] + 1;
      last_low = low_to[i] < 0 ? cycle : low_to[i];
      if (last_low < first_low) continue;
      if (last_low >= publish_last && first_low <= start_first) return 0;
      if (last_low >= publish_first && first_low <= start_last) result = -1;
    end
    return result;
  endfunction

  function cfi_ecf_block_result make_result(cfi_ecf_exp_block block, cfi_ecf_solver_model base, longint c_re[32][32],
                                            longint c_im[32][32], longint trace, bit warm);
    cfi_ecf_block_result result;
    cfi_ecf_solver_model solver_copy;
    int frames;
    int pixels;
    int gain;
    int xi[];
    int xq[];
    int yi[FramesMax];
    int yq[FramesMax];
    frames = int'(block.cfg.frames);
    pixels = int'(block.cfg.pixels);
    gain = int'(block.cfg.gain);
    solver_copy = base.copy();
    solver_copy.solve_with(block.cfg, c_re, c_im, trace, block.start_rows, warm);
    result = new();
    result.started_warm = warm;
    result.rank = solver_copy.rank;
    result.status = solver_copy.status;
    result.ritz = solver_copy.ritz;
    result.basis_rows = solver_copy.basis_rows;
    result.solver_after = solver_copy;
    result.beats = new[frames * pixels];
    result.saturated = new[frames * pixels];
    xi = new[frames];
    xq = new[frames];
    for (int p = 0; p < pixels; p++) begin
      for (int n = 0; n < frames; n++) begin
        xi[n] = block.xi[n * pixels + p];
        xq[n] = block.xq[n * pixels + p];
      end
      cfi_ecf_filter_model::run(frames, result.rank, result.basis_rows, xi, xq, yi, yq);
      for (int n = 0; n < frames; n++) begin
        cfi_ecf_out_beat_t beat;
        bit saturated;
        int position;
        position = p * frames + n;
        beat.tdata = cfi_ecf_filter_model::output_sample(yi[n], yq[n], gain, saturated);
        beat.tuser = '0;
        beat.tuser[TuserPixelBit] = n == 0;
        beat.tuser[TuserFirstBit] = p == 0 && n == 0;
        beat.tuser[TuserRankLsb+:RankW] = RankW'(result.rank);
        beat.tlast = position == frames * pixels - 1;
        result.beats[position] = beat;
        result.saturated[position] = saturated;
      end
    end
    return result;
  endfunction

  // the block's expected output, worked out when its first beat leaves
  function void compute(cfi_ecf_exp_block block);
    longint c_re[32][32];
    longint c_im[32][32];
    longint trace;
    cfi_ecf_solver_model base;
    int flag;
    bit base_doubtful;

    cfi_ecf_corr_model::run(int'(block.cfg.frames), int'(block.cfg.pixels), block.xi, block.xq, c_re, c_im, trace);

    // the warm result is that of the block solved before, as far as its beats have told which one it was
    base_doubtful = 0;
    if (previous == null) begin
      base = new();
    end else begin
      base = previous.results[0].solver_after;
      for (int r = 1; r < previous.results.size(); r++) base_doubtful = 1;
    end
    flag = 0;
    if (base.warm_eligible(block.cfg)) flag = previous == null ? 0 : flag_at_start(previous, block);
    block.results.delete();
    if (flag != 1) block.results.push_back(make_result(block, base, c_re, c_im, trace, 0));
    if (flag != 0) block.results.push_back(make_result(block, base, c_re, c_im, trace, 1));
    block.data_known = block.start_known && !(flag != 0 && base_doubtful);
    if (flag == 1) note(EcfEventWarmStart);
    block.computed = 1;
    previous = block;
    if (verbose)
      $display("ecf model: block %0d computed, %0d candidate(s), rank %0d, exponent %0d", block.index,
               block.results.size(), block.results[0].rank, block.results[0].status.exponent);
  endfunction

  // m_axis_tvalid_o seen high on the current edge; works out the block's expected output when its first beat
  // is offered
  function void out_valid();
    advance_to(cycle);
    if (blocks.size() > 0 && !blocks[0].computed) begin
      blocks[0].first_out_cycle = cycle;
      compute(blocks[0]);
    end
  endfunction

  // output beat taken on the current edge; returns "" when it matches, else what was expected
  function string out_beat(logic [31:0] tdata, logic [TuserOutW-1:0] tuser, logic tlast);
    cfi_ecf_exp_block block;
    cfi_ecf_out_beat_t seen;
    cfi_ecf_out_beat_t expected;
    cfi_ecf_out_beat_t care;
    string message;
    int position;
    int survivors;
    advance_to(cycle);
    if (blocks.size() == 0) return "output beat with no complete block";
    block = blocks[0];
    if (!block.computed) begin
      block.first_out_cycle = cycle;
      compute(block);
    end
    position = block.taken;
    seen.tdata = tdata;
    seen.tuser = tuser;
    seen.tlast = tlast;

    // without the start values only the framing is known
    care = '1;
    if (!block.data_known) begin
      care.tdata = '0;
      care.tuser[TuserRankLsb+:RankW] = '0;
    end
    survivors = 0;
    foreach (block.results[r]) if (((block.results[r].beats[position] ^ seen) & care) == '0) survivors++;
    if (survivors > 0) begin
      for (int r = block.results.size() - 1; r >= 0; r--)
        if (((block.results[r].beats[position] ^ seen) & care) != '0) block.results.delete(r);
    end
    expected = block.results[0].beats[position];
    message = survivors > 0 ? "" : $sformatf(
        "block %0d beat %0d (pixel %0d, sample %0d): expected tdata %08h tuser %02h tlast %0d, seen %08h %02h %0d",
        block.index, position, position / int'(block.cfg.frames), position % int'(block.cfg.frames),
        expected.tdata, expected.tuser, expected.tlast, tdata, tuser, tlast);
    if (survivors == 0) mismatches++;

    if (!block.data_known) begin
      counters[CountSaturated].event_at(cycle, 0);
      irq_bits[IrqSaturated].event_at(cycle, 0);
    end else if (block.results[0].saturated[position]) begin
      counters[CountSaturated].event_at(cycle);
      irq_bits[IrqSaturated].event_at(cycle);
      note(EcfEventSaturated, position);
    end
    block.taken++;
    if (block.taken == block.beats_total()) begin
      block.last_out_cycle = cycle;
      counters[CountDone].event_at(cycle);
      irq_bits[IrqDone].event_at(cycle);
      last_out = block;
      void'(blocks.pop_front());
      update_busy();
    end
    return message;
  endfunction

  // 1 when every complete block has been output
  function bit drained();
    return !open && blocks.size() == 0;
  endfunction

endclass
