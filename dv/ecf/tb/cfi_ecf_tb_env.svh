class cfi_ecf_tb_env;

  // The specification leaves the lag of counters and status bits behind their port event open ("a few
  // cycles"). The model lets each such value land anywhere in this many cycles after its event.
  localparam int EventLag = 8;

  virtual cfi_ecf_clock_if clock_vif;
  virtual cfi_ecf_in_if in_vif;
  virtual cfi_ecf_out_if out_vif;
  virtual cfi_ecf_apb_if apb_vif;

  cfi_ecf_model model;
  cfi_ecf_tb_driver driver;
  cfi_ecf_tb_sink sink;
  cfi_ecf_tb_apb apb;
  cfi_ecf_tb_scoreboard scoreboard;
  cfi_ecf_tb_coverage coverage;
  cfi_ecf_tb_ready_check ready_check;

  string test_name;
  longint cycle;
  longint watchdog_limit;
  longint drain_limit;
  int reads_checked;
  int writes_checked;
  int pin_checks;
  bit finished;

  // port measurements since the last reset
  longint in_stalls;
  longint stall_now;
  longint stall_longest;
  longint in_accepted;
  longint out_taken;
  longint complete_cycles[$];
  longint presented_cycles[$];
  longint done_cycles[$];
  longint last_accept_cycle;
  bit presented_open;
  int gap_run;
  int stall_run;
  int resets;

  function new(virtual cfi_ecf_clock_if clock_vif, virtual cfi_ecf_in_if in_vif,
               virtual cfi_ecf_out_if out_vif, virtual cfi_ecf_apb_if apb_vif);
    int value;
    this.clock_vif = clock_vif;
    this.in_vif = in_vif;
    this.out_vif = out_vif;
    this.apb_vif = apb_vif;
    model = new(EventLag);
    coverage = new();
    scoreboard = new(model);
    scoreboard.coverage = coverage;
    ready_check = new(model);
    driver = new(in_vif);
    sink = new(out_vif);
    apb = new(apb_vif);
    watchdog_limit = 4000000;
    drain_limit = 300000;
    if ($value$plusargs("watchdog=%d", watchdog_limit)) $display("watchdog at %0d cycles", watchdog_limit);
    if ($test$plusargs("verbose")) model.verbose = 1;
    if ($value$plusargs("gaps=%d", value)) driver.gap_percent = value;
    if ($value$plusargs("ready=%d", value)) sink.ready_percent = value;
    if ($value$plusargs("stalls=%d", value)) sink.stall_percent = value;
    if ($value$plusargs("error_limit=%d", value)) cfi_ecf_tb_report::limit = value;
  endfunction

  function void error(string text);
    cfi_ecf_tb_report::error(text);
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
    stall_now = 0;
    stall_longest = 0;
    in_accepted = 0;
    out_taken = 0;
    complete_cycles.delete();
    presented_cycles.delete();
    done_cycles.delete();
    presented_open = 0;
    gap_run = 0;
    stall_run = 0;
  endfunction

  // reset asserted on a clock edge and released on a later one, with the source emptied
  task reset_dut(int cycles = 8);
    clock_vif.rst_n <= 1'b0;
    driver.flush();
    repeat (cycles) @(posedge clock_vif.clk);
    clock_vif.rst_n <= 1'b1;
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
    cfi_ecf_read_t expected;
    expected = model.apb_read(addr);
    reads_checked++;
    if (expected.ranged) begin
      if ($isunknown(data) || longint'(data) < longint'(expected.low) || longint'(data) > longint'(expected.high))
        error($sformatf("apb read %03h: %0d, expected %0d to %0d", addr, data, expected.low, expected.high));
    end else if (((data ^ expected.data) & expected.mask) != 0 || $isunknown(data & expected.mask))
      error($sformatf("apb read %03h: expected %08h (mask %08h), seen %08h", addr, expected.data, expected.mask,
                      data));
    if (slverr !== expected.slverr)
      error($sformatf("apb read %03h: PSLVERR %b, expected %b", addr, slverr, expected.slverr));
  endfunction

  function void apply_write();
    int expected;
    expected = model.apb_write(int'(apb_vif.paddr), apb_vif.pwdata, apb_vif.pstrb, apb_vif.pslverr);
    writes_checked++;
    if (expected >= 0 && expected != int'(apb_vif.pslverr))
      error($sformatf("apb write %03h data %08h strobes %b: PSLVERR %b, expected %0d", apb_vif.paddr, apb_vif.pwdata,
                      apb_vif.pstrb, apb_vif.pslverr, expected));
  endfunction

  function void check_pins();
    int done;
    int fault;
    model.irq_expect(done, fault);
    pin_checks++;
    if (done >= 0 && apb_vif.irq_done !== 1'(done))
      error($sformatf("irq_done_o %b, expected %0d", apb_vif.irq_done, done));
    if (fault >= 0 && apb_vif.irq_error !== 1'(fault))
      error($sformatf("irq_error_o %b, expected %0d", apb_vif.irq_error, fault));
  endfunction

  function void sample_events();
    while (model.events.size() > 0) begin
      cfi_ecf_event_t entry;
      entry = model.events.pop_front();
      case (entry.kind)
        EcfEventBlockOpen: if (model.building != null) coverage.sample_cfg(model.building.cfg);
        EcfEventBlockComplete: complete_cycles.push_back(entry.cycle);
        default: ;
      endcase
      coverage.sample_event(entry.kind, entry.position, int'(model.active.frames), int'(model.active.pixels));
    end
  endfunction

  // the events of one edge go to the model in its order: read, input beat, write, output beat
  task monitor();
    forever begin
      bit apb_done;
      bit in_taken;
      bit out_beat;
      string ready_message;
      @(posedge clock_vif.clk);
      cycle++;
      model.at(cycle);
      if (clock_vif.rst_n !== 1'b1) begin
        model.reset();
        scoreboard.flush();
        clear_measurements();
        model.events.delete();
        ready_check.clear();
        continue;
      end
      check_pins();
      ready_message = ready_check.check(cycle, in_vif.tready, out_vif.tready);
      if (ready_message != "") error(ready_message);
      apb_done = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1;
      in_taken = in_vif.tvalid === 1'b1 && in_vif.tready === 1'b1;
      out_beat = out_vif.tvalid === 1'b1 && out_vif.tready === 1'b1;
      if (apb_done && !apb_vif.pwrite) check_read(int'(apb_vif.paddr), apb_vif.prdata, apb_vif.pslverr);
      if (in_taken) begin
        model.in_beat(in_vif.tuser, in_vif.tdata);
        in_accepted++;
        last_accept_cycle = cycle;
      end
      if (apb_done && apb_vif.pwrite) apply_write();
      if (apb_done) coverage.sample_access(int'(apb_vif.paddr), apb_vif.pwrite, apb_vif.pslverr);

      // the first output beat of a block is presented on the edge before it is first seen valid
      if (out_vif.tvalid === 1'b1 && out_vif.tuser[TuserFirstBit] === 1'b1 && !presented_open) begin
        presented_cycles.push_back(cycle - 1);
        presented_open = 1;
      end
      if (out_beat) begin
        scoreboard.observe(out_vif.tdata, out_vif.tuser, out_vif.tlast);
        out_taken++;
        if (out_vif.tuser[TuserFirstBit] === 1'b1) presented_open = 0;
        if (out_vif.tlast === 1'b1) done_cycles.push_back(cycle);
      end

      // flow measurements
      if (in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1) begin
        in_stalls++;
        stall_now++;
        if (stall_now > stall_longest) stall_longest = stall_now;
      end else stall_now = 0;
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
      sample_events();
      ready_check.arm(cycle);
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

  task program_cfg(cfi_ecf_cfg_t cfg);
    int offsets[$];
    logic [31:0] data[$];
    cfi_ecf_tb_cfg::image(cfg, offsets, data);
    foreach (offsets[i]) write_reg(offsets[i], data[i]);
  endtask

  task set_control(bit enable, bit commit);
    write_reg(RegControl, {30'd0, commit, enable});
  endtask

  task commit();
    set_control(model.enable, 1'b1);
  endtask

  task enable();
    set_control(1'b1, 1'b0);
  endtask

  task disable_block();
    set_control(1'b0, 1'b0);
  endtask

  static function int start_addr(int page, int vector, int element);
    return int'(RegStartBase) + page * int'(RegStartPageStride) + vector * int'(RegStartVectorStride) + 4 * element;
  endfunction

  // every word of a page, returns the number of refused writes
  task load_page(int page, cfi_ecf_tb_page_t words, output int refused);
    refused = 0;
    for (int j = 0; j < VectorsMax; j++)
      for (int n = 0; n < FramesMax; n++) begin
        bit slverr;
        write(start_addr(page, j, n), words[j][n], 4'hF, slverr);
        refused += slverr;
      end
  endtask

  // 0 polynomial, 1 random orthonormal, 2 any bits
  task load_basis(int page, int frames, int kind = 0);
    cfi_ecf_tb_page_t words;
    int refused;
    case (kind)
      1: cfi_ecf_tb_basis::random_orthonormal(frames, words);
      2: cfi_ecf_tb_basis::raw(words);
      default: cfi_ecf_tb_basis::polynomial(frames, words);
    endcase
    load_page(page, words, refused);
    if (refused != 0) error($sformatf("%0d start-basis writes refused on page %0d", refused, page));
  endtask

  // start basis, interrupts, set, commit while disabled, enable
  task setup(cfi_ecf_cfg_t cfg, int basis_kind = 0);
    load_basis(int'(cfg.start_page), int'(cfg.frames), basis_kind);
    write_reg(RegIrqEnable, 32'h3F);
    program_cfg(cfg);
    commit();
    enable();
  endtask

  task send(cfi_ecf_tb_item item);
    driver.send(item);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge clock_vif.clk);
  endtask

  task wait_stream_idle();
    while (!driver.idle()) @(posedge clock_vif.clk);
    @(posedge clock_vif.clk);
  endtask

  // every complete block out, then the lag of the counters
  task wait_drained();
    longint start;
    wait_stream_idle();
    start = cycle;
    while (model.blocks.size() > 0 || !scoreboard.idle()) begin
      @(posedge clock_vif.clk);
      if (cycle - start > drain_limit) begin
        error($sformatf("drain: %0d complete blocks still not out after %0d cycles, %0d beats of the current one taken",
                        model.blocks.size(), drain_limit, scoreboard.position));
        conclude();
      end
    end
    wait_cycles(2 * EventLag + 4);
  endtask

  // every register read once and checked by the monitor, interrupt pins on every edge
  task check_registers();
    logic [31:0] data;
    int offsets[$];
    offsets = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegFrames, RegPixels, RegSubspace,
                RegRank, RegTau, RegStart, RegGain, RegLastBlock, RegBlocksDone, RegBlocksDropped, RegStrayBeats,
                RegSaturated};
    for (int j = 0; j < VectorsMax; j++) offsets.push_back(int'(RegRitzBase) + 4 * j);
    foreach (offsets[i]) read(offsets[i], data);
  endtask

  function void summary();
    coverage.report();
    $display("summary: %0d beats in, %0d out (%0d matched) in %0d blocks, %0d pixels checked orthogonal (%0d skipped, worst margin %.6f LSB), %0d reads and %0d writes checked, %0d cycles",
             driver.accepted, scoreboard.beats_seen, scoreboard.beats_matched, scoreboard.blocks_seen,
             scoreboard.pixels_checked, scoreboard.pixels_skipped, scoreboard.worst_margin, reads_checked,
             writes_checked, cycle);
    $display("summary: input ready checked on %0d edges within blocks and %0d edges in steady state",
             ready_check.within_edges, ready_check.steady_edges);
  endfunction

  function void conclude();
    if (finished) return;
    finished = 1;
    summary();
    if (cfi_ecf_tb_report::errors == 0 && model.violations == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors, %0d model violations)", cfi_ecf_tb_report::errors, model.violations);
    $finish;
  endfunction

  task finish();
    wait_drained();
    check_registers();
    wait_cycles(4);
    scoreboard.report_leftovers();
    conclude();
  endtask

endclass
