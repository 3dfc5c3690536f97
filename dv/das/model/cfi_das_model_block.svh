typedef enum int {
  DasFiringOpen,
  DasFiringComplete,
  DasFiringDone,
  DasFiringDropped
} cfi_das_model_state_e;

// one firing from its firing start until it leaves or its drop releases the page
class cfi_das_model_firing;

  int id;
  cfi_das_cfg_t cfg;
  int first_line;
  bit group;
  longint start_edge;
  longint drop_edge;
  cfi_das_model_state_e state;
  cfi_das_model_record record;
  int beats;
  int outputs_left;

  function int total_beats();
    return int'(cfg.channels) * int'(cfg.samples) / BeatChannels;
  endfunction

endclass

// exact state after one edge of the fields that the ports show late
typedef struct {
  longint cycle;
  logic [5:0] status;
  bit pending;
  logic [IrqW-1:0] irq_enable;
} cfi_das_model_snapshot_t;

// The block at the transaction level. On every clock edge the testbench reports, in this order, an accepted
// input beat, a completed APB access, a taken output beat, and then calls end_edge().
class cfi_das_model;

  localparam int NumCounters = 4;
  localparam int CountDone = 0;
  localparam int CountDropped = 1;
  localparam int CountStray = 2;
  localparam int CountSaturated = 3;

  bit verbose;
  longint cycle;
  bit begun;

  // registers
  cfi_das_cfg_t shadow;
  cfi_das_cfg_t active;
  bit enable;
  bit pending;
  longint pending_since;
  longint stale_edge;
  logic [IrqW-1:0] irq_enable;
  bit line_page;
  cfi_das_model_page pages[Pages];
  cfi_das_model_lag counters[NumCounters];
  cfi_das_model_lag irq_bits[IrqW];

  // state before the events of the current edge, for decisions taken in an access phase
  bit edge_enable;
  bit edge_pending;
  cfi_das_cfg_t edge_active;
  cfi_das_cfg_t edge_shadow;

  // ingest
  cfi_das_model_firing current;
  bit discarding;
  int discard_left;
  longint enable_drop_edge;
  bit stop_waiting;

  // firings that hold a page, and the expected output
  cfi_das_model_firing holds[$];
  cfi_das_model_out_t expected[$];
  int firings_started;
  int firings_complete;
  int firings_dropped;
  int firings_done;
  int drops_cut_short;
  int drops_first_line;
  int drops_enable;
  int commits_applied;
  int commits_refused;
  int pages_refused;
  int undefined_firings;

  // a firing being received or discarded at the input, and its beats so far
  bit receiving;
  int position;

  cfi_das_model_snapshot_t history[$];

  function new();
    verbose = 0;
    cycle = 0;
    foreach (pages[p]) pages[p] = new();
    foreach (counters[i]) counters[i] = new();
    foreach (irq_bits[i]) irq_bits[i] = new();
    firings_started = 0;
    firings_complete = 0;
    firings_dropped = 0;
    firings_done = 0;
    drops_cut_short = 0;
    drops_first_line = 0;
    drops_enable = 0;
    commits_applied = 0;
    commits_refused = 0;
    pages_refused = 0;
    undefined_firings = 0;
    reset();
  endfunction

  // rst_ni low on this edge; the pages keep their contents
  function void reset();
    shadow = CfgReset;
    active = CfgReset;
    enable = 0;
    pending = 0;
    pending_since = -1;
    stale_edge = -1;
    irq_enable = '0;
    line_page = 0;
    foreach (counters[i]) counters[i].reset_at(cycle);
    foreach (irq_bits[i]) irq_bits[i].reset_at(cycle);
    current = null;
    discarding = 0;
    discard_left = 0;
    enable_drop_edge = -1;
    receiving = 0;
    position = 0;
    stop_waiting = 0;
    holds.delete();
    expected.delete();
    history.delete();
    edge_enable = 0;
    edge_pending = 0;
    edge_active = active;
    edge_shadow = shadow;
    begun = 1;
  endfunction

  function void note(string text);
    if (verbose) $display("das model: cycle %0d %s", cycle, text);
  endfunction

  static function bit legal(cfi_das_cfg_t cfg);
    if (cfg.channels < ChannelsMin || cfg.channels > ChannelsMax || cfg.channels % 4 != 0) return 0;
    if (cfg.samples < SamplesMin || cfg.samples > SamplesMax) return 0;
    if (cfg.lines < LinesMin || cfg.lines > LinesMax) return 0;
    if (cfg.depth < DepthMin || cfg.depth > DepthMax) return 0;
    if (cfg.rho > RhoMax) return 0;
    if (cfg.half_width_min < HalfWidthMin) return 0;
    return 1;
  endfunction

  // edge start

  function void begin_edge();
    if (begun) return;
    begun = 1;
    edge_enable = enable;
    edge_pending = pending;
    edge_active = active;
    edge_shadow = shadow;

    // a write clearing ENABLE drops the open firing one edge later
    if (cycle == enable_drop_edge) begin
      if (current != null) begin
        drop(current, "enable cleared");
        drops_enable++;
      end
      current = null;
      discarding = 0;
      receiving = 0;
      position = 0;
    end

    // pending request, except on the edge after a shadow write
    if (decidable()) begin
      if (!legal(shadow)) begin
        pending = 0;
        irq_bits[IrqConfig].event_at(cycle);
        commits_refused++;
        note("pending commit refused");
      end else if (!enable) begin
        apply();
      end
    end
  endfunction

  function bit decidable();
    return pending && cycle > pending_since && cycle != stale_edge;
  endfunction

  function void apply();
    active = shadow;
    pending = 0;
    commits_applied++;
    note($sformatf("commit applied: C %0d N_in %0d M %0d N_out %0d page %0d", active.channels, active.samples,
                   active.lines, active.depth, active.page));
  endfunction

  // firings

  function void drop(cfi_das_model_firing firing, string why);
    firing.state = DasFiringDropped;
    firing.drop_edge = cycle;
    firing.record = null;
    firings_dropped++;
    counters[CountDropped].event_at(cycle);
    irq_bits[IrqDropped].event_at(cycle);
    note($sformatf("firing %0d dropped (%s)", firing.id, why));
  endfunction

  // page words that a firing reads but that were never written make its output undefined
  function bit page_defined(cfi_das_model_firing firing);
    cfi_das_model_page page;
    page = pages[firing.cfg.page];
    for (int c = 0; c < int'(firing.cfg.channels); c++)
    for (int j = 0; j < 3; j++) if (firing.cfg.mask[c] && page.position_written[c][j] != 4'hF) return 0;
    foreach (page.window[i]) if (page.window_written[i][2:0] != 3'h7) return 0;
    for (int e = firing.first_line; e < firing.first_line + int'(firing.cfg.lines); e++)
    for (int f = 0; f < LineFields; f++) if (page.line_written[e][f] != 4'hF) return 0;
    return 1;
  endfunction

  function void complete(cfi_das_model_firing firing);
    if (!page_defined(firing)) begin
      undefined_firings++;
      $display("das model: firing %0d reads page %0d words that were never written", firing.id, firing.cfg.page);
    end
    firing.state = DasFiringComplete;
    firing.outputs_left = int'(firing.cfg.lines) * int'(firing.cfg.depth);
    firings_complete++;
    cfi_das_model_arith::beamform(firing.cfg, pages[firing.cfg.page], firing.record, firing.first_line, firing.group,
                                  expected, firing.id);
    firing.record = null;
    note($sformatf("firing %0d complete, %0d samples expected", firing.id, firing.outputs_left));
  endfunction

  function void stray();
    counters[CountStray].event_at(cycle);
  endfunction

  // input beat accepted on this edge
  function void beat(logic [127:0] tdata, logic [TuserInW-1:0] tuser);
    cfi_das_model_firing firing;
    begin_edge();
    if (!enable) begin
      stray();
      return;
    end
    if (tuser[TuserFiringBit]) begin
      if (current != null) begin
        drop(current, "cut short");
        drops_cut_short++;
      end
      current = null;
      discarding = 0;
      receiving = 1;
      position = 1;
      if (decidable() && legal(shadow)) apply();
      firing = new();
      firing.id = firings_started++;
      firing.cfg = active;
      firing.first_line = int'(tuser[TuserInW-1:TuserLineLsb]);
      firing.group = tuser[TuserGroupBit];
      firing.start_edge = cycle;
      firing.drop_edge = -1;
      firing.beats = 1;
      holds.push_back(firing);
      note($sformatf("firing %0d start, line %0d", firing.id, firing.first_line));
      if (firing.first_line + int'(active.lines) > LineEntries) begin
        drop(firing, "first line");
        drops_first_line++;
        discarding = 1;
        discard_left = firing.total_beats() - 1;
        return;
      end
      firing.state = DasFiringOpen;
      firing.record = new(int'(active.channels), int'(active.samples));
      firing.record.put_beat(0, tdata);
      current = firing;
      return;
    end
    if (current != null) begin
      current.record.put_beat(current.beats, tdata);
      current.beats++;
      position++;
      if (current.beats == current.total_beats()) begin
        complete(current);
        current = null;
        receiving = 0;
        position = 0;
      end
      return;
    end
    if (discarding) begin
      discard_left--;
      position++;
      if (discard_left == 0) begin
        discarding = 0;
        receiving = 0;
        position = 0;
      end
      return;
    end
    stray();
  endfunction

  // output beat taken on this edge; returns 1 when it is the expected one
  function bit take(logic [31:0] tdata, logic [TuserOutW-1:0] tuser, logic tlast, output string why);
    cfi_das_model_out_t head;
    bit ok;
    begin_edge();
    why = "";
    if (expected.size() == 0) begin
      why = "output beat with none expected";
      return 0;
    end
    head = expected.pop_front();
    ok = tdata === head.tdata && tuser === head.tuser && tlast === head.tlast;
    if (!ok)
      why = $sformatf(
          "firing %0d line %0d depth %0d: expected data %08h tuser %0d tlast %0d, seen %08h tuser %0d tlast %0d",
          head.firing,
          head.line,
          head.depth,
          head.tdata,
          head.tuser,
          head.tlast,
          tdata,
          tuser,
          tlast
      );
    if (head.saturated) begin
      counters[CountSaturated].event_at(cycle);
      irq_bits[IrqSaturated].event_at(cycle);
    end
    if (head.tlast) finish(head.firing);
    return ok;
  endfunction

  function void finish(int id);
    foreach (holds[i]) begin
      if (holds[i].id == id) begin
        holds[i].state = DasFiringDone;
        holds.delete(i);
        break;
      end
    end
    firings_done++;
    counters[CountDone].event_at(cycle);
    irq_bits[IrqDone].event_at(cycle);
    note($sformatf("firing %0d done", id));
  endfunction

  // pages

  // a page named by the state before this edge, or held by a firing on this edge
  function bit page_in_use(int page);
    if (edge_enable && int'(edge_active.page) == page) return 1;
    if (edge_enable && edge_pending && int'(edge_shadow.page) == page) return 1;
    foreach (holds[i]) begin
      if (int'(holds[i].cfg.page) != page) continue;
      if (holds[i].state != DasFiringDropped || cycle <= holds[i].drop_edge + 1) return 1;
    end
    return 0;
  endfunction

  // the same rule as a write on the next edge would see it
  function bit page_in_use_next(int page);
    if (enable && int'(active.page) == page) return 1;
    if (enable && pending && int'(shadow.page) == page) return 1;
    foreach (holds[i]) begin
      if (int'(holds[i].cfg.page) != page) continue;
      if (holds[i].state != DasFiringDropped || cycle + 1 <= holds[i].drop_edge + 1) return 1;
    end
    return 0;
  endfunction

  function bit busy_now();
    if (current != null) return 1;
    foreach (holds[i]) if (holds[i].state == DasFiringComplete) return 1;
    return 0;
  endfunction

  // register map

  typedef enum int {
    MapNone,
    MapId,
    MapControl,
    MapStatus,
    MapIrqStatus,
    MapIrqEnable,
    MapShadow,
    MapCounter,
    MapLinePage,
    MapPosition,
    MapWindow,
    MapLine
  } map_e;

  static function map_e decode(logic [ApbAddrW-1:0] addr, output int page, output int index, output int field);
    int word;
    word = int'(addr) & 'hFFFC;
    page = 0;
    index = 0;
    field = 0;
    if (word >= int'(RegLineBase)) begin
      index = (word - int'(RegLineBase)) / int'(RegLineStride);
      field = (word / 4) % 16;
      return field < LineFields ? MapLine : MapNone;
    end
    if (word >= int'(RegPositionBase) && word < int'(RegWindowBase)) begin
      page = (word - int'(RegPositionBase)) / int'(RegPositionPageStride);
      index = (word / int'(RegPositionStride)) % ChannelsMax;
      field = (word / 4) % 4;
      return field < 3 ? MapPosition : MapNone;
    end
    if (word >= int'(RegWindowBase) && word < int'(RegWindowBase) + Pages * int'(RegWindowPageStride)) begin
      page = (word - int'(RegWindowBase)) / int'(RegWindowPageStride);
      index = (word / 4) % 64;
      return index < WindowEntries ? MapWindow : MapNone;
    end
    case (word)
      int'(RegId): return MapId;
      int'(RegControl): return MapControl;
      int'(RegStatus): return MapStatus;
      int'(RegIrqStatus): return MapIrqStatus;
      int'(RegIrqEnable): return MapIrqEnable;
      int'(RegChannels), int'(RegSamples), int'(RegLines), int'(RegDepth), int'(RegRho), int'(RegAlpha),
      int'(RegHalfWidth), int'(RegShift), int'(RegPage), int'(RegMaskLo), int'(RegMaskHi):
      return MapShadow;
      int'(RegFiringsDone), int'(RegFiringsDropped), int'(RegStrayBeats), int'(RegSaturated): begin
        index = (word - int'(RegFiringsDone)) / 4;
        return MapCounter;
      end
      int'(RegLinePage): return MapLinePage;
      default: return MapNone;
    endcase
  endfunction

  static function logic [31:0] shadow_word(cfi_das_cfg_t cfg, int word);
    case (word)
      int'(RegChannels): return 32'(cfg.channels);
      int'(RegSamples): return 32'(cfg.samples);
      int'(RegLines): return 32'(cfg.lines);
      int'(RegDepth): return 32'(cfg.depth);
      int'(RegRho): return 32'(cfg.rho);
      int'(RegAlpha): return 32'(cfg.alpha);
      int'(RegHalfWidth): return 32'(cfg.half_width_min);
      int'(RegShift): return 32'(cfg.shift);
      int'(RegPage): return 32'(cfg.page);
      int'(RegMaskLo): return cfg.mask[31:0];
      default: return cfg.mask[63:32];
    endcase
  endfunction

  static function void set_shadow_word(ref cfi_das_cfg_t cfg, input int word, input logic [31:0] value);
    case (word)
      int'(RegChannels): cfg.channels = value[ChannelsW-1:0];
      int'(RegSamples): cfg.samples = value[SamplesW-1:0];
      int'(RegLines): cfg.lines = value[LinesW-1:0];
      int'(RegDepth): cfg.depth = value[DepthW-1:0];
      int'(RegRho): cfg.rho = value[RhoW-1:0];
      int'(RegAlpha): cfg.alpha = value[AlphaW-1:0];
      int'(RegHalfWidth): cfg.half_width_min = value[HalfWidthW-1:0];
      int'(RegShift): cfg.shift = value[ShiftW-1:0];
      int'(RegPage): cfg.page = value[0];
      int'(RegMaskLo): cfg.mask[31:0] = value;
      default: cfg.mask[63:32] = value;
    endcase
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  static function logic [31:0] line_mask(int field);
    case (field)
      FieldX0, FieldZ0, FieldT0, FieldA0, FieldR0: return 32'h0FFF_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function logic [31:0] irq_status_exact();
    logic [31:0] value;
    value = '0;
    for (int i = 0; i < IrqW; i++) value[i] = irq_bits[i].value(0, cycle + 1) != 0;
    return value;
  endfunction

  function logic [5:0] status_exact();
    logic [5:0] value;
    value[StatusEnabledBit] = enable;
    value[StatusCommitBit] = pending;
    value[StatusFiringOpenBit] = current != null;
    value[StatusPageLsb] = page_in_use_next(0);
    value[StatusPageLsb+1] = page_in_use_next(1);
    value[StatusBusyBit] = busy_now();
    return value;
  endfunction

  function longint counter(int index);
    return counters[index].value(0, cycle + 1);
  endfunction

  function int outputs_pending();
    return expected.size();
  endfunction

  // APB write completed on this edge; returns the expected PSLVERR
  function bit write(logic [ApbAddrW-1:0] addr, logic [31:0] data, logic [3:0] strb);
    int page;
    int index;
    int field;
    int word;
    map_e kind;
    logic [31:0] value;
    begin_edge();
    kind = decode(addr, page, index, field);
    word = int'(addr) & 'hFFFC;
    case (kind)
      MapNone: return 1;
      MapId, MapStatus: return 0;
      MapControl: begin
        if (!strb[0]) return 0;
        if (data[CtrlCommitBit]) begin
          if (!legal(shadow)) begin
            irq_bits[IrqConfig].event_at(cycle);
            commits_refused++;
            note("commit write refused");
            return 1;
          end
          pending = 1;
          pending_since = cycle;
          note("commit requested");
        end
        set_enable(data[CtrlEnableBit]);
        return 0;
      end
      MapIrqStatus: begin
        if (strb[0]) for (int i = 0; i < IrqW; i++) if (data[i]) irq_bits[i].clear_at(cycle);
        return 0;
      end
      MapIrqEnable: begin
        if (strb[0]) irq_enable = data[IrqW-1:0];
        return 0;
      end
      MapShadow: begin
        set_shadow_word(shadow, word, merge(shadow_word(shadow, word), data, strb));
        stale_edge = cycle + 1;
        return 0;
      end
      MapCounter: begin
        counters[index].clear_at(cycle);
        return 0;
      end
      MapLinePage: begin
        if (strb[0]) line_page = data[0];
        return 0;
      end
      default: ;
    endcase

    // page windows
    if (kind == MapLine) page = int'(line_page);
    if (page_in_use(page)) begin
      irq_bits[IrqPage].event_at(cycle);
      pages_refused++;
      note($sformatf("page %0d write refused at %04h", page, addr));
      return 1;
    end
    case (kind)
      MapPosition: begin
        case (field)
          0: value = 32'(pages[page].x[index]);
          1: value = 32'(pages[page].z[index]);
          default: value = 32'(pages[page].s[index]);
        endcase
        value = merge(value, data, strb);
        case (field)
          0: pages[page].x[index] = value[CoordW-1:0];
          1: pages[page].z[index] = value[CoordW-1:0];
          default: pages[page].s[index] = value[CoordW-1:0];
        endcase
        pages[page].position_written[index][field] |= strb;
      end
      MapWindow: begin
        value = merge(32'(pages[page].window[index]), data, strb);
        pages[page].window[index] = value[WindowW-1:0];
        pages[page].window_written[index] |= strb;
      end
      default: begin
        value = merge(pages[page].line[index][field], data, strb);
        pages[page].line[index][field] = value & line_mask(field);
        pages[page].line_written[index][field] |= strb;
      end
    endcase
    return 0;
  endfunction

  function void set_enable(bit value);
    if (value == enable) return;
    enable = value;
    if (!value) begin
      enable_drop_edge = cycle + 1;
      stop_waiting = 1;
      note("enable cleared");
    end else begin
      stop_waiting = 0;
      note("enable set");
    end
  endfunction

  // APB read completed on this edge: exact data of the state before the edge, and the expected PSLVERR
  function bit read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    int page;
    int index;
    int field;
    int word;
    map_e kind;
    begin_edge();
    kind = decode(addr, page, index, field);
    word = int'(addr) & 'hFFFC;
    data = '0;
    case (kind)
      MapNone: return 1;
      MapId: data = BlockId;
      MapControl: begin
        data[CtrlEnableBit] = edge_enable;
        data[CtrlCommitBit] = snapshot(0).pending;
      end
      MapStatus: data[5:0] = snapshot(0).status;
      MapIrqStatus: for (int i = 0; i < IrqW; i++) data[i] = irq_bits[i].value(0, cycle) != 0;
      MapIrqEnable: data[IrqW-1:0] = irq_enable;
      MapShadow: data = shadow_word(shadow, word);
      MapCounter: data = 32'(counters[index].value(0, cycle));
      MapLinePage: data[0] = line_page;
      MapPosition: begin
        case (field)
          0: data = 32'(pages[page].x[index]);
          1: data = 32'(pages[page].z[index]);
          default: data = 32'(pages[page].s[index]);
        endcase
      end
      MapWindow: data = 32'(pages[page].window[index]);
      default: data = pages[line_page].line[index][field];
    endcase
    return 0;
  endfunction

  // the exact state after edge cycle - 1 - delay
  function cfi_das_model_snapshot_t snapshot(int delay);
    cfi_das_model_snapshot_t result;
    longint wanted;
    wanted = cycle - 1 - delay;
    result.cycle = wanted;
    result.status = '0;
    result.pending = 0;
    result.irq_enable = '0;
    for (int i = history.size() - 1; i >= 0; i--) begin
      if (history[i].cycle <= wanted) return history[i];
    end
    return history.size() > 0 ? history[0] : result;
  endfunction

  function bit [3:0] written_bytes(map_e kind, int page, int index, int field);
    case (kind)
      MapPosition: return pages[page].position_written[index][field];
      MapWindow: return pages[page].window_written[index];
      MapLine: return pages[line_page].line_written[index][field];
      default: return 4'hF;
    endcase
  endfunction

  // checks a completed read, accepting STATUS[5:2], IRQ_STATUS and the counters at any latency up to LagMax
  function bit read_ok(logic [ApbAddrW-1:0] addr, logic [31:0] seen, bit seen_err, output string why);
    logic [31:0] exact;
    bit err;
    int page;
    int index;
    int field;
    map_e kind;
    bit found;
    bit [3:0] written;
    err = read(addr, exact);
    kind = decode(addr, page, index, field);
    why = "";
    if (seen_err !== err) begin
      why = $sformatf("read %04h: expected PSLVERR %0d, seen %0d", addr, err, seen_err);
      return 0;
    end
    case (kind)
      MapStatus: begin
        if (seen[31:6] !== '0) begin
          why = $sformatf("read STATUS: reserved bits set, %08h", seen);
          return 0;
        end
        if (seen[1:0] !== exact[1:0]) begin
          why = $sformatf("read STATUS: expected bits 1:0 = %0d, seen %0d", exact[1:0], seen[1:0]);
          return 0;
        end
        for (int b = 2; b < 6; b++) begin
          found = 0;
          for (int d = 0; d <= LagMax; d++) if (snapshot(d).status[b] === seen[b]) found = 1;
          if (!found) begin
            why = $sformatf("read STATUS: bit %0d = %0d matches no recent state (exact %08h)", b, seen[b], exact);
            return 0;
          end
        end
        return 1;
      end
      MapIrqStatus: begin
        if (seen[31:IrqW] !== '0) begin
          why = $sformatf("read IRQ_STATUS: reserved bits set, %08h", seen);
          return 0;
        end
        for (int b = 0; b < IrqW; b++) begin
          if (!irq_bits[b].accepts(longint'(seen[b]), cycle, 1)) begin
            why = $sformatf("read IRQ_STATUS: bit %0d = %0d matches no recent state (exact %08h)", b, seen[b],
                            exact);
            return 0;
          end
        end
        return 1;
      end
      MapCounter: begin
        if (!counters[index].accepts(longint'(seen), cycle, 0)) begin
          why = $sformatf("read counter %04h: %0d matches no recent count (exact %0d)", addr, seen, exact);
          return 0;
        end
        return 1;
      end
      default: begin
        // page bytes never written since power-up are undefined and match anything
        written = written_bytes(kind, page, index, field);
        for (int b = 0; b < 32; b++) begin
          if (written[b/8] && seen[b] !== exact[b]) begin
            why = $sformatf("read %04h: expected %08h, seen %08h", addr, exact, seen);
            return 0;
          end
        end
        return 1;
      end
    endcase
  endfunction

  // interrupt outputs as seen in the cycle after an edge, checked after that edge's end_edge()
  function bit irq_ok(bit done, bit error);
    bit done_ok;
    bit error_ok;
    logic [IrqW-1:0] bits;
    logic [IrqW-1:0] enables[2];
    enables[0] = irq_enable;
    enables[1] = snapshot(1).irq_enable;
    done_ok = 0;
    error_ok = 0;
    for (int d = 0; d <= LagMax + 1; d++) begin
      for (int b = 0; b < IrqW; b++) bits[b] = irq_bits[b].value(d, cycle) != 0;
      foreach (enables[e]) begin
        if (|(bits & enables[e] & IrqDoneMask) == done) done_ok = 1;
        if (|(bits & enables[e] & IrqErrorMask) == error) error_ok = 1;
      end
    end
    return done_ok && error_ok;
  endfunction

  // edge end
  function void end_edge();
    cfi_das_model_snapshot_t entry;
    begin_edge();

    // dropped firings release their page after the edge that follows the drop
    for (int i = holds.size() - 1; i >= 0; i--)
    if (holds[i].state == DasFiringDropped && holds[i].drop_edge + 1 <= cycle) holds.delete(i);

    // stop report once the pipeline is empty
    if (stop_waiting && !enable && !busy_now()) begin
      stop_waiting = 0;
      irq_bits[IrqStopped].event_at(cycle + 1);
      note("stopped");
    end

    entry.cycle = cycle;
    entry.status = status_exact();
    entry.pending = pending;
    entry.irq_enable = irq_enable;
    history.push_back(entry);
    while (history.size() > 2 * LagMax + 4) void'(history.pop_front());
    foreach (counters[i]) counters[i].prune(cycle);
    foreach (irq_bits[i]) irq_bits[i].prune(cycle);
    cycle++;
    begun = 0;
  endfunction

endclass
