class cfi_das_tb_env;

  // counters and status bits may lag their port event by up to this many edges
  localparam int EventLag = 8;

  virtual cfi_das_clock_if clock_vif;
  virtual cfi_das_in_if in_vif;
  virtual cfi_das_out_if out_vif;
  virtual cfi_das_apb_if apb_vif;

  cfi_das_model model;
  cfi_das_tb_driver driver;
  cfi_das_tb_sink sink;
  cfi_das_tb_apb apb;
  cfi_das_tb_scoreboard scoreboard;
  cfi_das_tb_coverage coverage;
  cfi_das_tb_ready_check ready_check;

  string test_name;
  longint cycle;
  longint watchdog_limit;
  longint drain_limit;
  longint last_access_cycle;
  int undefined_seen;
  int reads_checked;
  int writes_checked;
  int pin_checks;
  bit finished;

  // port measurements since the last reset
  longint in_stalls;
  longint in_accepted;
  longint out_taken;
  longint first_beat_cycles[$];
  longint last_beat_cycles[$];
  longint presented_cycles[$];
  longint done_cycles[$];
  bit presented_open;
  longint last_take_cycle;
  longint spacing_min;
  longint spacing_max;
  int gap_run;
  int stall_run;
  longint counts[4];
  int drop_counts[3];
  int commits_applied;

  // line table entries written since power-up, by page * 512 + entry
  bit line_written[int];

  // every firing sent, for the cover points
  int geometry_kind;
  int window_kind;

  function new(virtual cfi_das_clock_if clock_vif, virtual cfi_das_in_if in_vif,
               virtual cfi_das_out_if out_vif, virtual cfi_das_apb_if apb_vif);
    int value;
    this.clock_vif = clock_vif;
    this.in_vif = in_vif;
    this.out_vif = out_vif;
    this.apb_vif = apb_vif;
    model = new();
    coverage = new();
    scoreboard = new(model);
    scoreboard.coverage = coverage;
    ready_check = new(model);
    driver = new(in_vif);
    sink = new(out_vif);
    apb = new(apb_vif);
    watchdog_limit = 2000000;
    drain_limit = 200000;
    geometry_kind = GeometryLinear;
    window_kind = WindowHann;
    if ($value$plusargs("watchdog=%d", watchdog_limit)) $display("watchdog at %0d cycles", watchdog_limit);
    if ($test$plusargs("verbose")) model.verbose = 1;
    if ($value$plusargs("gaps=%d", value)) driver.gap_percent = value;
    if ($value$plusargs("ready=%d", value)) sink.ready_percent = value;
    if ($value$plusargs("stalls=%d", value)) sink.stall_percent = value;
    if ($value$plusargs("error_limit=%d", value)) cfi_das_tb_report::limit = value;
  endfunction

  function void error(string text);
    cfi_das_tb_report::error(text);
  endfunction

  task start();
    apb.idle();
    fork
      monitor();
      driver.run();
      sink.run();
      watchdog();
    join_none
  endtask

  function void clear_measurements();
    in_stalls = 0;
    in_accepted = 0;
    out_taken = 0;
    first_beat_cycles.delete();
    last_beat_cycles.delete();
    presented_cycles.delete();
    done_cycles.delete();
    presented_open = 0;
    clear_spacing();
    gap_run = 0;
    stall_run = 0;
    foreach (counts[i]) counts[i] = 0;
    drop_counts = '{model.drops_cut_short, model.drops_first_line, model.drops_enable};
    commits_applied = model.commits_applied;
  endfunction

  // edges between samples taken within a firing
  function void clear_spacing();
    spacing_min = 1 << 30;
    spacing_max = 0;
  endfunction

  // reset asserted on a clock edge and released on a later one, with the source emptied
  task reset_dut(int cycles = 8);
    reset_pulse(cycles);
    @(posedge clock_vif.clk);
  endtask

  // the same, returning on the releasing edge so that the caller acts in the first cycle after reset
  task reset_pulse(int cycles = 8);
    clock_vif.rst_n <= 1'b0;
    driver.flush();
    repeat (cycles) @(posedge clock_vif.clk);
    clock_vif.rst_n <= 1'b1;
  endtask

  task watchdog();
    forever begin
      @(posedge clock_vif.clk);
      if (cycle == watchdog_limit) begin
        error($sformatf("watchdog: %0d cycles", cycle));
        conclude();
      end
    end
  endtask

  function void check_read(int addr, logic [31:0] data, bit slverr);
    string why;
    reads_checked++;
    if (!model.read_ok(16'(addr), data, slverr, why))
      error($sformatf("apb read %04h: seen %08h PSLVERR %b, %s", addr, data, slverr, why));
  endfunction

  function void apply_write();
    bit expected;
    expected = model.write(apb_vif.paddr, apb_vif.pwdata, apb_vif.pstrb);
    writes_checked++;
    if (expected !== apb_vif.pslverr)
      error($sformatf("apb write %04h data %08h strobes %b: PSLVERR %b, expected %b", apb_vif.paddr, apb_vif.pwdata,
                      apb_vif.pstrb, apb_vif.pslverr, expected));
    if (apb_vif.pslverr === 1'b1) begin
      if (apb_vif.paddr == RegControl) coverage.sample_event(EventCommitRefused);
      else if (apb_vif.paddr >= RegPositionBase) coverage.sample_event(EventPageRefused);
    end
  endfunction

  // events from the model's exact counters: done, dropped, stray, saturated
  function void sample_counts();
    for (int i = 0; i < 4; i++) begin
      longint now;
      now = model.counter(i);
      if (now > counts[i])
        case (i)
          0: coverage.sample_event(EventComplete);
          2: coverage.sample_event(EventStray);
          3: coverage.sample_event(EventSaturated);
          default: ;
        endcase
      counts[i] = now;
    end
    if (model.drops_cut_short > drop_counts[0]) coverage.sample_event(EventCutShort);
    if (model.drops_first_line > drop_counts[1]) coverage.sample_event(EventFirstLine);
    if (model.drops_enable > drop_counts[2]) coverage.sample_event(EventEnableDrop);
    drop_counts = '{model.drops_cut_short, model.drops_first_line, model.drops_enable};
    if (model.commits_applied > commits_applied)
      coverage.sample_event(model.enable ? EventCommitFiring : EventCommitIdle);
    commits_applied = model.commits_applied;
  endfunction

  // the events of one edge go to the model in its order: input beat, write, read, output beat
  task monitor();
    forever begin
      bit apb_done;
      bit in_taken;
      bit out_beat;
      string ready_message;
      @(posedge clock_vif.clk);
      cycle++;
      if (clock_vif.rst_n !== 1'b1) begin
        model.reset();
        model.end_edge();
        scoreboard.flush();
        clear_measurements();
        ready_check.clear();
        continue;
      end

      // pins as they were after the previous edge
      pin_checks++;
      if (!model.irq_ok(apb_vif.irq_done, apb_vif.irq_error))
        error($sformatf("irq_done_o %b irq_error_o %b not as the interrupt status allows", apb_vif.irq_done,
                        apb_vif.irq_error));
      ready_message = ready_check.check(in_vif.tready);
      if (ready_message != "") error(ready_message);

      apb_done = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1;
      in_taken = in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1;
      out_beat = out_vif.tvalid === 1'b1 && out_vif.tready === 1'b1;
      if (in_taken) begin
        model.beat(in_vif.tdata, in_vif.tuser);
        in_accepted++;
        if (in_vif.mark_first === 1'b1) first_beat_cycles.push_back(cycle);
        if (in_vif.mark_last === 1'b1) last_beat_cycles.push_back(cycle);
      end
      if (apb_done && apb_vif.pwrite) apply_write();
      if (apb_done && !apb_vif.pwrite) check_read(int'(apb_vif.paddr), apb_vif.prdata, apb_vif.pslverr);
      if (apb_done) begin
        coverage.sample_access(int'(apb_vif.paddr), apb_vif.pwrite, apb_vif.pslverr);
        last_access_cycle = cycle;
      end

      // a firing's first sample is presented on the edge before it is first seen valid
      if (out_vif.tvalid === 1'b1 && out_vif.tuser[TuserFiringBit] === 1'b1 && !presented_open) begin
        presented_cycles.push_back(cycle - 1);
        presented_open = 1;
      end
      if (out_beat) begin
        scoreboard.observe(out_vif.tdata, out_vif.tuser, out_vif.tlast);
        out_taken++;
        if (out_vif.tuser[TuserFiringBit] === 1'b1) presented_open = 0;
        else begin
          if (cycle - last_take_cycle < spacing_min) spacing_min = cycle - last_take_cycle;
          if (cycle - last_take_cycle > spacing_max) spacing_max = cycle - last_take_cycle;
        end
        last_take_cycle = cycle;
        if (out_vif.tlast === 1'b1) done_cycles.push_back(cycle);
      end
      model.end_edge();

      // a firing that reads page words never written has no defined output, so a test must not send one
      if (model.undefined_firings > undefined_seen) begin
        error("a firing read page words that were never written, so its samples are not checked");
        undefined_seen = model.undefined_firings;
      end

      // flow measurements
      if (in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1) in_stalls++;
      if (in_vif.tvalid !== 1'b1 && !driver.idle()) gap_run++;
      else if (in_taken) begin
        coverage.sample_flow(gap_run, 0);
        gap_run = 0;
      end
      if (out_vif.tvalid === 1'b1 && out_vif.tready !== 1'b1) stall_run++;
      else if (out_beat) begin
        coverage.sample_flow(0, stall_run);
        stall_run = 0;
      end
      sample_counts();
      ready_check.arm(in_taken, in_vif.mark_first === 1'b1, in_vif.mark_last === 1'b1);
    end
  endtask

  // register access
  task write(int addr, logic [31:0] data, logic [3:0] strb, output bit slverr);
    logic [31:0] rdata;
    apb.access(1'b1, addr, data, strb, rdata, slverr);
  endtask

  task write_reg(int addr, logic [31:0] data);
    bit slverr;
    write(addr, data, 4'hF, slverr);
  endtask

  task read(int addr, output logic [31:0] data);
    bit slverr;
    apb.access(1'b0, addr, '0, '0, data, slverr);
  endtask

  task program_cfg(cfi_das_cfg_t cfg);
    int offsets[$];
    logic [31:0] data[$];
    cfi_das_tb_cfg::image(cfg, offsets, data);
    foreach (offsets[i]) write_reg(offsets[i], data[i]);
  endtask

  task set_control(bit enable, bit commit, output bit slverr);
    write(RegControl, {30'd0, commit, enable}, 4'hF, slverr);
  endtask

  task commit();
    bit slverr;
    set_control(model.enable, 1'b1, slverr);
  endtask

  task enable();
    bit slverr;
    set_control(1'b1, 1'b0, slverr);
  endtask

  task disable_block();
    bit slverr;
    set_control(1'b0, 1'b0, slverr);
  endtask

  static function int position_addr(int page, int channel, int coordinate);
    return int'(RegPositionBase) + page * int'(RegPositionPageStride) + channel * int'(RegPositionStride) +
        4 * coordinate;
  endfunction

  static function int window_addr(int page, int entry);
    return int'(RegWindowBase) + page * int'(RegWindowPageStride) + 4 * entry;
  endfunction

  static function int line_addr(int entry, int field);
    return int'(RegLineBase) + entry * int'(RegLineStride) + 4 * field;
  endfunction

  // Positions of the first channels, the window and the given line entries of one page; returns the number
  // of refused writes. LINE_PAGE is left on the page.
  task load_page(int index, cfi_das_tb_page page, int channels, int entries[$], output int refused);
    bit slverr;
    refused = 0;
    for (int c = 0; c < channels; c++) begin
      write(position_addr(index, c, 0), 32'(page.x[c]), 4'hF, slverr);
      refused += slverr;
      write(position_addr(index, c, 1), 32'(page.z[c]), 4'hF, slverr);
      refused += slverr;
      write(position_addr(index, c, 2), 32'(page.s[c]), 4'hF, slverr);
      refused += slverr;
    end
    for (int i = 0; i < WindowEntries; i++) begin
      write(window_addr(index, i), 32'(page.window[i]), 4'hF, slverr);
      refused += slverr;
    end
    write_reg(RegLinePage, 32'(index));
    foreach (entries[n]) begin
      if ($test$plusargs("show_pages")) begin
        string text;
        text = "";
        for (int f = 0; f < LineFields; f++) text = {text, $sformatf(" %08h", page.words[entries[n]*16+f])};
        $display("page %0d line %0d:%s", index, entries[n], text);
      end
      begin
        int entry_refused;
        entry_refused = 0;
        for (int f = 0; f < LineFields; f++) begin
          write(line_addr(entries[n], f), page.words[entries[n]*16+f], 4'hF, slverr);
          entry_refused += slverr;
        end
        refused += entry_refused;
        if (entry_refused == 0) line_written[index*LineEntries+entries[n]] = 1;
      end
    end
  endtask

  // the whole page a set uses, with an error on any refusal
  task load_for(cfi_das_cfg_t cfg, cfi_das_tb_page page, int first, int channels = ChannelsMax);
    int entries[$];
    int refused;
    for (int m = 0; m < int'(cfg.lines); m++) entries.push_back((first + m) % LineEntries);
    load_page(int'(cfg.page), page, channels, entries, refused);
    geometry_kind = page.kind;
    window_kind = page.window_kind;
    if (refused != 0) error($sformatf("%0d page writes refused on page %0d", refused, cfg.page));
  endtask

  // interrupts, set, commit while disabled, enable
  task start_with(cfi_das_cfg_t cfg);
    write_reg(RegIrqEnable, 32'h3F);
    program_cfg(cfg);
    commit();
    enable();
  endtask

  task send(cfi_das_tb_item item);
    driver.send(item);
  endtask

  // a firing of fresh data, with its cover points
  task send_firing(cfi_das_cfg_t cfg, int first, cfi_das_tb_data_e kind = DataRandom, bit group = 0,
                   int keep = -1);
    cfi_das_tb_record record;
    record = new(int'(cfg.channels), int'(cfg.samples));
    record.fill(kind);
    coverage.sample_cfg(cfg, geometry_kind, window_kind);
    driver.send(cfi_das_tb_source::firing(record, first, group, keep));
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge clock_vif.clk);
  endtask

  task wait_stream_idle();
    while (!driver.idle()) @(posedge clock_vif.clk);
    @(posedge clock_vif.clk);
  endtask

  // every expected sample out, then the lag of the counters
  task wait_drained();
    longint start;
    wait_stream_idle();
    start = cycle;
    while (model.outputs_pending() > 0 || !scoreboard.idle()) begin
      @(posedge clock_vif.clk);
      if (cycle - start > drain_limit) begin
        error($sformatf("drain: %0d expected samples still not out after %0d cycles", model.outputs_pending(),
                        drain_limit));
        conclude();
      end
    end
    wait_cycles(2 * EventLag + 4);
  endtask

  // every register read once and checked by the monitor
  task check_registers();
    logic [31:0] data;
    int offsets[$];
    offsets = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegChannels, RegSamples, RegLines,
                RegDepth, RegRho, RegAlpha, RegHalfWidth, RegShift, RegPage, RegMaskLo, RegMaskHi, RegFiringsDone,
                RegFiringsDropped, RegStrayBeats, RegSaturated, RegLinePage};
    foreach (offsets[i]) read(offsets[i], data);
  endtask

  function void summary();
    coverage.report();
    $display("summary: %0d beats in, %0d samples out (%0d matched, %0d nonzero) in %0d firings, %0d saturated, %0d reads and %0d writes checked, %0d interrupt pin checks, %0d cycles",
             driver.accepted, scoreboard.beats_seen, scoreboard.beats_matched, scoreboard.nonzero_seen,
             scoreboard.firings_seen, scoreboard.saturated_seen, reads_checked, writes_checked, pin_checks, cycle);
    $display("summary: input ready checked on %0d edges within firings by the model, %0d by the marked beats, and %0d edges of no-stall runs",
             ready_check.within_edges, ready_check.own_edges, ready_check.whole_run_edges);
  endfunction

  function void conclude();
    if (finished) return;
    finished = 1;
    summary();
    if (cfi_das_tb_report::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", cfi_das_tb_report::errors);
    $finish;
  endfunction

  task finish();
    wait_drained();
    check_registers();
    wait_cycles(4);
    scoreboard.report_leftovers();
    if (scoreboard.beats_seen == 0 && !$test$plusargs("no_output"))
      error("no output sample was checked in this test");
    conclude();
  endtask

endclass
