// reset alone, in mid-traffic, with accesses in the first cycle after it, and with an access held across it
class cfi_das_test_reset extends cfi_das_test_base;

  // an APB access and an input beat both in the first cycle after reset
  task release_with_access(int offset, bit write = 0);
    logic [31:0] data;
    env.reset_pulse(6);
    env.coverage.sample_reset(3);
    fork
      send_stray(1);
      if (write) env.write_reg(offset, 32'h2A);
      else env.read(offset, data);
    join
    if (env.apb.last_waits != 0) error($sformatf("access in the first cycle after reset: %0d wait states",
                                                 env.apb.last_waits));
    env.wait_cycles(4);
    if (env.in_accepted != 1) error("beat offered in the first cycle after reset not taken");
  endtask

  // An access whose setup phase falls in reset, held in its access phase across the release. PREADY rises
  // on the first edge at which reset is high, so exactly one wait state follows the release.
  // With started set, the access phase begins out of reset and reset falls inside it, between two edges.
  task access_across_reset(bit write, int offset, logic [31:0] wdata, output logic [31:0] rdata,
                           input bit started = 0);
    virtual cfi_das_apb_if vif;
    int waits;
    bit slverr;
    vif = env.apb_vif;
    if (!started) begin
      env.clock_vif.rst_n <= 1'b0;
      env.driver.flush();
      env.wait_cycles(4);
    end
    env.apb.lock.get();
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= 16'(offset);
    vif.pwdata <= wdata;
    vif.pstrb <= write ? 4'hF : 4'h0;
    vif.pprot <= 3'd0;
    env.wait_cycles(1);
    vif.penable <= 1'b1;
    if (started) begin
      #0.7;
      env.clock_vif.rst_n = 1'b0;
      env.driver.flush();
      env.wait_cycles(4);
    end else env.wait_cycles(3);
    env.clock_vif.rst_n <= 1'b1;
    waits = 0;
    forever begin
      env.wait_cycles(1);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits == 16) break;
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    env.apb.idle();
    env.apb.lock.put();
    env.coverage.sample_reset(4);
    if (waits != 1)
      error($sformatf("access to %04h held across reset: %0d wait states after the release, 1 expected", offset,
                      waits));
    if (slverr !== 1'b0) error($sformatf("access to %04h held across reset: PSLVERR %b", offset, slverr));
  endtask

  task held();
    cfi_das_cfg_t cfg;
    logic [31:0] data;
    cfg = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    load(cfg);
    env.program_cfg(cfg);
    access_across_reset(1'b1, RegControl, 32'h3, data);
    env.read(RegControl, data);
    if (data[CtrlEnableBit] !== 1'b1) error($sformatf("CONTROL %08h after a write held across reset", data));

    // the reset set applies at the first start: C = 64, N_in = 2,048 is too long here, so commit the small one
    env.program_cfg(cfg);
    env.commit();
    send_firings(cfg, 1);
    env.wait_drained();
    if (env.scoreboard.firings_seen != 1) error("no firing out after ENABLE written across reset");
    access_across_reset(1'b0, RegSamples, '0, data);
    if (data !== 32'd2048) error($sformatf("SAMPLES read across reset %08h, 2048 expected", data));

    // access phases begun before the reset and held through it
    access_across_reset(1'b1, RegLines, 32'd3, data, 1'b1);
    env.read(RegLines, data);
    if (data !== 32'd3) error($sformatf("LINES %08h after a write held through reset, 3 expected", data));
    access_across_reset(1'b0, RegDepth, '0, data, 1'b1);
    if (data !== 32'd1024) error($sformatf("DEPTH read held through reset %08h, 1024 expected", data));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    send_firings(cfg, 1);
  endtask

  // Rounds of a random set and traffic, each ended by a reset at a random point: in a firing at the input,
  // while firings are read, or with the output part way through a firing
  task random_points();
    cfi_das_tb_cfg random_cfg;
    random_cfg = new();
    random_cfg.max_beats = 512;
    random_cfg.max_reads = 512;
    for (int round = 0; round < arg("rounds", 6); round++) begin
      cfi_das_cfg_t cfg;
      int point;
      if (!random_cfg.randomize()) error("reset: configuration randomize failed");
      cfg = random_cfg.value();
      load(cfg, cfi_das_tb_geometry_e'($urandom_range(GeometryLinear, GeometryConvex)));
      env.start_with(cfg);
      env.sink.ready_percent = $urandom_range(30, 100);
      send_firings(cfg, $urandom_range(2, 4));
      point = $urandom_range(0, 2);
      case (point)
        0: wait_position($urandom_range(1, cfi_das_tb_cfg::beats(cfg) - 1));
        1: begin
          wait_firings_complete(1);
          env.wait_cycles($urandom_range(1, 40));
        end
        default: while (env.scoreboard.position == 0) env.wait_cycles(1);
      endcase
      env.coverage.sample_reset(point == 0 ? 1 : 2);
      $display("reset: round %0d, %s, reset at point %0d on cycle %0d", round, cfi_das_tb_cfg::text(cfg), point,
               env.cycle);
      if (round % 2) release_with_access(RegIrqEnable, 1'b1);
      else release_with_access(RegStatus);
      env.check_registers();
    end
    cfg_after_reset();
  endtask

  // one firing of a fresh set after the last reset, so the test ends with output checked
  task cfg_after_reset();
    cfi_das_cfg_t cfg;
    cfg = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    env.sink.ready_percent = 100;
    setup(cfg);
    send_firings(cfg, 1);
    env.wait_drained();
    expect_counter(RegFiringsDone, 1, "firing after the last reset");
  endtask

  task body();
    cfi_das_cfg_t cfg;
    int beats;
    string name;
    if (!$value$plusargs("case=%s", name)) name = "all";
    if (name == "held") begin
      held();
      return;
    end
    if (name == "random") begin
      random_points();
      return;
    end
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 16), arg("samples", 128), arg("lines", 4), arg("depth", 64));
    beats = cfi_das_tb_cfg::beats(cfg);
    env.sink.ready_percent = arg("ready", 70);

    // alone, with nothing in flight
    env.wait_cycles(20);
    env.coverage.sample_reset(0);
    release_with_access(RegChannels);
    env.wait_cycles(2 * env.EventLag);
    env.check_registers();
    expect_counter(RegStrayBeats, 1, "beat in the first cycle after reset");

    // with a firing open at the input and firings in the pipeline
    setup(cfg);
    send_firings(cfg, 4);
    wait_firings_complete(2);
    wait_position(beats / 3);
    env.coverage.sample_reset(env.scoreboard.position > 0 ? 2 : 1);
    release_with_access(RegControl);
    env.check_registers();
    if (env.in_vif.tready !== 1'b1) error("TREADY low after reset");

    // the pages keep their contents through reset, so no reload
    env.start_with(cfg);
    send_firings(cfg, 2);
    env.wait_drained();
    expect_counter(RegFiringsDone, 2, "firings after reset");

    // with the output held and the pipeline full
    env.sink.hold = 1;
    send_firings(cfg, 3);
    wait_firings_complete(3);
    env.wait_cycles(500);
    env.coverage.sample_reset(2);
    release_with_access(RegStatus);
    env.sink.hold = 0;
    env.check_registers();
    env.start_with(cfg);
    send_firings(cfg, 1);
    env.wait_drained();
    expect_counter(RegFiringsDone, 1, "firing after the second reset");
  endtask

endclass
