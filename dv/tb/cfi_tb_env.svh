class cfi_env;

  // the specification calls the latency from a port event to its counter or status bit a few cycles
  localparam int EventLag = 32;

  virtual cfi_clock_if clock_vif;
  virtual cfi_axis_if axis_vif;
  virtual cfi_apb_if apb_vif;
  virtual cfi_axi_if axi_vif;

  cfi_system_model model;
  cfi_stream_driver stream;
  cfi_apb_driver apb;
  cfi_axi_memory memory;
  cfi_scoreboard scoreboard;
  cfi_tb_coverage coverage;

  string test_name;
  longint cycle;
  longint watchdog_limit;
  longint drain_limit;
  int reads_checked;
  bit finished;

  // frame done seen at the interrupt pin
  int done_rises;
  bit done_pin_before;
  bit done_enable_before;
  longint done_enable_cycle;
  bit done_watch;
  int done_clears;

  function new(virtual cfi_clock_if clock_vif, virtual cfi_axis_if axis_vif, virtual cfi_apb_if apb_vif,
               virtual cfi_axi_if axi_vif, logic [3:0] axi_id);
    this.clock_vif = clock_vif;
    this.axis_vif = axis_vif;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    model = new(TbAxiAddrW);
    scoreboard = new(model);
    coverage = new();
    scoreboard.coverage = coverage;
    stream = new(axis_vif);
    apb = new(apb_vif);
    memory = new(axi_vif, axi_id);
    memory.scoreboard = scoreboard;
    memory.model = model;
    memory.coverage = coverage;
    watchdog_limit = 2000000;
    drain_limit = 400000;
    if ($value$plusargs("watchdog=%d", watchdog_limit)) $display("watchdog at %0d cycles", watchdog_limit);
    if ($test$plusargs("verbose")) model.verbose = 1;

    // memory and stream behaviour for any test
    void'($value$plusargs("aw_ready=%d", memory.aw_ready_percent));
    void'($value$plusargs("w_ready=%d", memory.w_ready_percent));
    void'($value$plusargs("b_delay=%d", memory.b_delay_max));
    void'($value$plusargs("gaps=%d", stream.gap_percent));
    if ($test$plusargs("bready_first_cycle")) memory.bready_first_cycle = 1;
  endfunction

  function void error(string text);
    cfi_tb_report::error(text);
  endfunction

  task start();
    apb.idle();
    fork
      monitor();
      stream.run();
      memory.run();
      watchdog();
    join_none
  endtask

  // reset held for a number of cycles, released on a clock edge
  task reset_dut(int cycles = 8);
    clock_vif.rst_n <= 1'b0;
    stream.flush();
    repeat (cycles) @(posedge clock_vif.clk);
    clock_vif.rst_n <= 1'b1;
    @(posedge clock_vif.clk);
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
    logic [31:0] expected;
    logic [31:0] mask;
    bit expected_slverr;
    int index;

    // a bit cleared under traffic with its event still possibly on the way may read 1, once
    if ((addr & ~3) == RegIrqStatus && model.drained && model.irq_open != 0) begin
      $display("IRQ_STATUS read %02h, model %02h, bits %02h open after a W1C under traffic", data[IrqW-1:0],
               model.irq_status, model.irq_open);
      if (!$isunknown(data[IrqW-1:0])) model.irq_status |= data[IrqW-1:0] & model.irq_open;
      model.irq_open = '0;
    end
    expected = model.read_expect(addr, mask, expected_slverr);
    reads_checked++;

    // the first quiet read after a clear under traffic must lie in the window of that clear
    index = ((addr & ~3) - RegGroupsAccepted) / 4;
    if (cfi_system_model::is_counter(addr & ~3) && mask != 0 &&
        (model.counter_slack[index] > 0 || model.counter_below[index] > 0)) begin
      longint low;
      longint high;
      low = longint'(model.counters[index]) - model.counter_below[index];
      high = longint'(model.counters[index]) + model.counter_slack[index];
      if (!$isunknown(data) && longint'(data) >= low && longint'(data) <= high) begin
        $display("counter %03h read %0d, window %0d to %0d after a clear under traffic", addr, data, low, high);
        model.counters[index] = data;
        expected = data;
      end else begin
        error($sformatf("counter %03h read %0d, outside the window %0d to %0d after a clear under traffic",
                        addr, data, low, high));
        expected = data;
      end
      model.counter_slack[index] = 0;
      model.counter_below[index] = 0;
    end
    if (((data ^ expected) & mask) != 0 || $isunknown(data & mask))
      error($sformatf("apb read %03h: expected %08h (mask %08h), seen %08h", addr, expected, mask, data));
    if (slverr != expected_slverr)
      error($sformatf("apb read %03h: PSLVERR %b, expected %b", addr, slverr, expected_slverr));
  endfunction

  // reads see the state before the edge, beats go before writes of the same edge
  task monitor();
    forever begin
      bit apb_done;
      bit clear_first;
      @(posedge clock_vif.clk);
      cycle++;
      model.cycle = cycle;
      if (clock_vif.rst_n !== 1'b1) begin
        if (axis_vif.tready !== 1'b0) error("TREADY not low in reset");
        if (apb_vif.pready !== 1'b0) error("PREADY not low in reset");
        if (apb_vif.irq_done !== 1'b0 || apb_vif.irq_error !== 1'b0) error("interrupt not low in reset");
        model.reset();
        scoreboard.flush();
        done_rises = 0;
        done_pin_before = 0;
        done_enable_before = 0;
        continue;
      end
      check_done_pin();
      if ($isunknown(axis_vif.tready)) error("TREADY unknown");
      if (!model.enable && axis_vif.tready === 1'b1) error("TREADY high while ENABLE is 0");
      if ($isunknown(apb_vif.irq_done) || $isunknown(apb_vif.irq_error)) error("interrupt unknown");
      apb_done = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1;
      if (apb_done && !apb_vif.pwrite) check_read(apb_vif.paddr, apb_vif.prdata, apb_vif.pslverr);

      // an event on the edge of a clearing write is kept, so clears go first
      clear_first = apb_done && apb_vif.pwrite &&
          (cfi_system_model::is_counter(apb_vif.paddr & ~3) || (apb_vif.paddr & ~3) == RegIrqStatus);
      model.records_observed = scoreboard.records_observed;
      if (clear_first) begin
        apply_write();
        open_window(apb_vif.paddr & ~3, apb_vif.pwdata, apb_vif.pstrb);
      end
      if (axis_vif.tvalid === 1'b1 && axis_vif.tready === 1'b1) begin
        model.beat(axis_vif.tuser, axis_vif.tdata);
        scoreboard.compare();
      end
      if (apb_done && apb_vif.pwrite && !clear_first) apply_write();
      if (apb_done) coverage.sample_access(apb_vif.paddr, apb_vif.pwrite, apb_vif.pslverr);
      sample_events();
      model.track_pages();
    end
  endtask

  function int count_responses_before(longint limit);
    int count;
    count = 0;
    foreach (memory.b_cycles[i]) if (memory.b_cycles[i] < limit) count++;
    return count;
  endfunction

  // every record and B response of the first frames since reset must be through once they are reported done
  function void check_frames_done(int frames, string when);
    longint records_needed;
    longint responses_needed;
    if (frames <= 0) return;
    if (frames > model.frame_records_end.size()) begin
      error($sformatf("%s: %0d frames done, only %0d closed at the input", when, frames,
                      model.frame_records_end.size()));
      return;
    end
    records_needed = model.frame_records_end[frames-1];
    responses_needed = model.frame_bursts_end[frames-1];
    if (scoreboard.records_observed < records_needed)
      error($sformatf("%s: %0d frames done with %0d of their %0d records written", when, frames,
                      scoreboard.records_observed, records_needed));
    if (memory.b_cycles.size() < responses_needed ||
        (responses_needed > 0 && memory.b_cycles[responses_needed-1] >= cycle))
      error($sformatf("%s: %0d frames done, %0d of their %0d B responses returned before this edge", when,
                      frames, count_responses_before(cycle), responses_needed));
  endfunction

  // the pin is registered, so a rise with DONE enabled for a few cycles means that a frame done set the
  // bit, and at least one more frame is done than at the previous rise
  function void check_done_pin();
    bit enabled;
    enabled = model.irq_enable[IrqDone];
    if (enabled != done_enable_before) done_enable_cycle = cycle;
    done_enable_before = enabled;
    if (enabled && cycle - done_enable_cycle > 2 && !done_pin_before && apb_vif.irq_done === 1'b1) begin
      done_rises++;
      check_frames_done(done_rises, "irq_done_o rose");
    end
    done_pin_before = apb_vif.irq_done === 1'b1;
  endfunction

  // Frames closed at the input whose done may still be on the way at this edge. A frame is done within
  // EventLag cycles of its last B response, and frames are done in order, so a frame without bursts is
  // done once a later frame with bursts is.
  function int frames_done_before(longint clear_edge);
    int closed;
    closed = model.frame_bursts_end.size();
    for (int frame = closed - 1; frame >= model.frames_settled; frame--) begin
      longint first;
      longint last;
      first = frame > 0 ? model.frame_bursts_end[frame-1] : 0;
      last = model.frame_bursts_end[frame];
      if (last > first && memory.b_cycles.size() >= last && memory.b_cycles[last-1] < clear_edge - EventLag)
        return frame + 1;
    end
    return model.frames_settled;
  endfunction

  function int error_responses(longint from, longint to);
    int count;
    count = 0;
    foreach (memory.error_cycles[i]) if (memory.error_cycles[i] >= from && memory.error_cycles[i] < to) count++;
    return count;
  endfunction

  // Window of a counter clear or W1C under traffic. Events at or after the clearing edge count after it,
  // and events that the design may still be reporting (counted by the model before the edge) may or may
  // not. Output-side counters are windowed here, input-side ones by the model.
  function void open_window(int offset, logic [31:0] data, logic [3:0] strb);
    int settled;
    int closed;
    int flash;
    bit aborted;
    int late_errors;
    if (model.drained) return;
    settled = frames_done_before(cycle);
    closed = model.frame_bursts_end.size();
    flash = 0;
    aborted = 0;
    for (int frame = settled; frame < closed; frame++) begin
      flash += model.frame_flash[frame];
      aborted |= model.frame_aborted[frame];
    end

    // a B response already sampled on this edge counts after the clear
    late_errors = error_responses(cycle, cycle + 1);
    if (offset == RegFramesDone) model.counter_slack[CountFrames] = closed - settled;
    if (offset == RegFlashLines) model.counter_slack[CountFlash] = flash;
    if (offset == RegAxiErrors) begin
      model.counters[CountAxi] = late_errors;
      model.counter_slack[CountAxi] = error_responses(cycle - EventLag, cycle);
    end
    if (offset == RegIrqStatus && strb[0]) begin
      logic [IrqW-1:0] pending;
      pending = '0;
      pending[IrqDone] = closed > settled;
      pending[IrqAborted] = aborted;
      pending[IrqDropped] = model.drop_cycle >= cycle - EventLag;
      pending[IrqAxi] = error_responses(cycle - EventLag, cycle) > 0;
      if (late_errors > 0) model.irq_status[IrqAxi] = 1'b1;
      model.irq_open |= data[IrqW-1:0] & pending & ~model.irq_status;
    end
    if (cfi_system_model::is_counter(offset) || offset == RegIrqStatus)
      $display("clear of %03h under traffic at cycle %0d: %0d frames may still report, status bits %02h open",
               offset, cycle, closed - settled, model.irq_open);
  endfunction

  function void sample_events();
    while (model.events.size() > 0) begin
      cfi_model_event_t event_value;
      event_value = model.events.pop_front();
      if (event_value.kind == EventFrameOpen) coverage.sample_cfg(model.frame.cfg);
      else coverage.sample_event(event_value);
    end
  endfunction

  function void apply_write();
    int expected;
    expected = model.apb_write(apb_vif.paddr, apb_vif.pwdata, apb_vif.pstrb, apb_vif.pslverr);
    if (expected >= 0 && expected != apb_vif.pslverr)
      error($sformatf("apb write %03h data %08h: PSLVERR %b, expected %0d", apb_vif.paddr, apb_vif.pwdata,
                      apb_vif.pslverr, expected));
    scoreboard.compare();
  endfunction

  // register access
  task write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF, output bit slverr);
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

  task program_cfg(cfi_cfg_t cfg);
    int offsets[$];
    logic [31:0] data[$];
    cfi_model_regs::image(cfg, offsets, data);
    foreach (offsets[i]) write_reg(offsets[i], data[i]);
  endtask

  // clears DONE after every rise of irq_done_o, so each frame done shows as a rise of its own
  task start_done_watch();
    done_watch = 1;
    fork
      while (done_watch) begin
        @(posedge clock_vif.clk);
        if (done_watch && clock_vif.rst_n === 1'b1 && apb_vif.irq_done === 1'b1) begin
          write_reg(RegIrqStatus, 32'(IrqDoneMask));
          done_clears++;
          wait_cycles(3);
        end
      end
    join_none
  endtask

  task stop_done_watch();
    done_watch = 0;
    wait_cycles(8);
  endtask

  // FRAMES_DONE as read now, with every frame it counts checked as complete
  task check_frames_done_count(output logic [31:0] frames);
    read(RegFramesDone, frames);
    check_frames_done(int'(frames), "FRAMES_DONE read");
  endtask

  task set_control(bit enable, bit commit);
    write_reg(RegControl, {30'd0, commit, enable});
  endtask

  task commit();
    set_control(model.enable, 1'b1);
  endtask

  task enable();
    set_control(1'b1, 1'b0);
    stream.clear_stalls();
  endtask

  task disable_block();
    set_control(1'b0, 1'b0);
  endtask

  function int coef_addr(int page, int k, int n);
    return RegCoefBase + page * RegCoefPageStride + k * RegCoefVectorStride + 4 * n;
  endfunction

  // returns the number of refused writes
  task load_basis(int page, cfi_basis_t coef, output int refused);
    refused = 0;
    for (int k = 0; k < BasisMax; k++)
      for (int n = 0; n < EnsMax; n++) begin
        bit slverr;
        write(coef_addr(page, k, n), 32'(coef[k][n]), 4'hF, slverr);
        refused += slverr;
      end
  endtask

  task load_polynomial(int page, int ensemble, int order);
    cfi_basis_t coef;
    int refused;
    cfi_basis::polynomial(ensemble, order, coef);
    load_basis(page, coef, refused);
    if (refused != 0) error($sformatf("%0d coefficient writes refused on page %0d", refused, page));
  endtask

  // program, load the basis, commit while disabled and enable
  task setup(cfi_cfg_t cfg, bit random_basis = 0);
    cfi_basis_t coef;
    int refused;
    if (random_basis) cfi_basis::random_orthonormal(int'(cfg.ensemble), int'(cfg.order), coef);
    else cfi_basis::polynomial(int'(cfg.ensemble), int'(cfg.order), coef);
    load_basis(int'(cfg.page), coef, refused);
    if (refused != 0) error($sformatf("%0d coefficient writes refused on page %0d", refused, cfg.page));
    write_reg(RegIrqEnable, 32'h3F);
    program_cfg(cfg);
    commit();
    enable();
  endtask

  // closes an open frame once the queued stimulus has gone in
  task disable_block_when_idle();
    wait_stream_idle();
    disable_block();
  endtask

  task send(cfi_tb_group group);
    stream.send(group);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge clock_vif.clk);
  endtask

  task wait_stream_idle();
    while (!stream.idle()) @(posedge clock_vif.clk);
    @(posedge clock_vif.clk);
  endtask

  // every expected write seen, memory quiet and every frame reported
  task wait_drained();
    longint start;
    logic [31:0] frames;
    wait_stream_idle();
    start = cycle;
    while (!(scoreboard.settled() && memory.idle())) begin
      @(posedge clock_vif.clk);
      if (cycle - start > drain_limit) begin
        error($sformatf("drain: no progress after %0d cycles, %0d records and %0d bursts expected, %0d outstanding",
                        drain_limit, model.records.size(), model.bursts.size(), memory.outstanding));
        scoreboard.report_leftovers();
        conclude();
      end
    end
    forever begin
      read(RegFramesDone, frames);
      if (longint'(frames) >= model.counters[CountFrames]) break;
      if (cycle - start > drain_limit) begin
        error($sformatf("drain: FRAMES_DONE %0d, expected %0d", frames, model.counters[CountFrames]));
        break;
      end
      wait_cycles(16);
    end
    wait_cycles(16);
    model.set_drained();
  endtask

  // every register checked against the model, interrupt pins included
  task check_registers();
    logic [31:0] data;
    int offsets[$];
    offsets = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegGroupsAccepted,
                RegGroupsDropped, RegBeatsDiscarded, RegFramesDone, RegFlashLines, RegAxiErrors};
    foreach (offsets[i]) read(offsets[i], data);
    if (apb_vif.irq_done !== model.irq_done())
      error($sformatf("irq_done_o %b, expected %b", apb_vif.irq_done, model.irq_done()));
    if (apb_vif.irq_error !== model.irq_error())
      error($sformatf("irq_error_o %b, expected %b", apb_vif.irq_error, model.irq_error()));
  endtask

  function void summary();
    coverage.report();
    $display("summary: %0d beats, %0d records and %0d bursts matched, %0d frames (%0d aborted), %0d reads checked, max outstanding %0d",
             stream.accepted, scoreboard.records_matched, scoreboard.bursts_matched, model.frames_closed,
             model.frames_aborted, reads_checked, memory.max_outstanding);
    $display("counters: accepted %0d dropped %0d discarded %0d frames %0d flash %0d axi %0d",
             model.counters[CountAccepted], model.counters[CountDropped], model.counters[CountDiscarded],
             model.counters[CountFrames], model.counters[CountFlash], model.counters[CountAxi]);
    $display("coefficient writes: %0d decided by the model, %0d undecided", model.coef_decided,
             model.coef_undecided);
    for (int page = 0; page < CoefPages; page++)
      $display("page %0d: undecided on %0d cycles, longest stretch %0d cycles", page,
               model.page_undecided_cycles[page], model.page_undecided_longest[page]);
    $display("frame done: %0d rises of irq_done_o checked, %0d B responses since reset", done_rises,
             memory.b_cycles.size());
  endfunction

  function void conclude();
    if (finished) return;
    finished = 1;
    summary();
    if (cfi_tb_report::errors == 0 && model.violations == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", cfi_tb_report::errors + model.violations);
    $finish;
  endfunction

  task finish();
    wait_drained();
    check_registers();
    scoreboard.report_leftovers();
    conclude();
  endtask

endclass
