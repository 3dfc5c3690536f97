// commits at firing boundaries and their races, and refused commits of every illegal kind
class cfi_das_test_commit extends cfi_das_test_base;

  cfi_das_cfg_t sets[$];
  int firsts[$];

  // sets that change C, N_in and M at every step, on alternating pages, each with lines of its own
  function void make_sets();
    sets.delete();
    firsts.delete();
    sets.push_back(cfi_das_tb_cfg::fixed(64, 64, 2, 16, 0));
    sets.push_back(cfi_das_tb_cfg::fixed(8, 128, 4, 32, 1));
    sets.push_back(cfi_das_tb_cfg::fixed(36, 64, 1, 40, 0));
    sets.push_back(cfi_das_tb_cfg::fixed(16, 96, 16, 16, 1));
    sets.push_back(cfi_das_tb_cfg::fixed(4, 64, 3, 24, 0));
    firsts = '{0, 40, 100, 300, 200};
    sets[1].rho = 31'h2800_0000;
    sets[2].mask = 64'hF0F0_FFFF_0FFF_FFFF;
    sets[3].alpha = 16'h1000;
    sets[4].shift = 4'd0;
  endfunction

  task load_sets();
    foreach (sets[i]) load(sets[i], i % 2 ? GeometryPhased : GeometryLinear, firsts[i]);
  endtask

  // the samples of the firing out last, against its own set
  function void check_length(cfi_das_cfg_t cfg, string what);
    int length;
    if (env.scoreboard.lengths.size() == 0) begin
      error($sformatf("%s: no firing out", what));
      return;
    end
    length = env.scoreboard.lengths[$];
    if (length != cfi_das_tb_cfg::outputs(cfg))
      error($sformatf("%s: %0d samples out, %0d expected from %s", what, length, cfi_das_tb_cfg::outputs(cfg),
                      cfi_das_tb_cfg::text(cfg)));
  endfunction

  task wait_started(int count);
    while (env.first_beat_cycles.size() < count) env.wait_cycles(1);
  endtask

  task boundary();
    int started;
    make_sets();
    load_sets();
    env.write_reg(RegIrqEnable, 32'h3F);
    env.program_cfg(sets[0]);
    env.commit();
    env.enable();
    started = 0;
    foreach (sets[i]) begin
      if (i > 0) begin
        // the next set is written while the last one's firings are in flight
        env.program_cfg(sets[i]);
        env.commit();
      end
      send_firings(sets[i], 2, firsts[i]);
      started += 2;

      // the next request must come after this set's last firing start, or that start would apply it
      wait_started(started);
    end
    env.wait_drained();
    if (env.scoreboard.lengths.size() != 2 * sets.size())
      error($sformatf("boundary: %0d firings out, %0d expected", env.scoreboard.lengths.size(), 2 * sets.size()));
    else
      foreach (env.scoreboard.lengths[i])
        if (env.scoreboard.lengths[i] != cfi_das_tb_cfg::outputs(sets[i/2]))
          error($sformatf("boundary: firing %0d has %0d samples, %0d expected", i, env.scoreboard.lengths[i],
                          cfi_das_tb_cfg::outputs(sets[i/2])));
  endtask

  // one field of a legal set made illegal
  function cfi_das_cfg_t illegal(cfi_das_cfg_t base, int kind, output string what);
    cfi_das_cfg_t cfg;
    cfg = base;
    case (kind)
      0: begin cfg.channels = 0; what = "C = 0"; end
      1: begin cfg.channels = 2; what = "C = 2"; end
      2: begin cfg.channels = 30; what = "C = 30, not a multiple of 4"; end
      3: begin cfg.channels = 68; what = "C = 68"; end
      4: begin cfg.channels = 127; what = "C = 127"; end
      5: begin cfg.samples = 63; what = "N_in = 63"; end
      6: begin cfg.samples = 2049; what = "N_in = 2049"; end
      7: begin cfg.samples = 0; what = "N_in = 0"; end
      8: begin cfg.lines = 0; what = "M = 0"; end
      9: begin cfg.lines = 17; what = "M = 17"; end
      10: begin cfg.lines = 31; what = "M = 31"; end
      11: begin cfg.depth = 15; what = "N_out = 15"; end
      12: begin cfg.depth = 2049; what = "N_out = 2049"; end
      13: begin cfg.depth = 0; what = "N_out = 0"; end
      14: begin cfg.rho = 31'h4000_0001; what = "rho just above 4"; end
      15: begin cfg.rho = 31'h7FFF_FFFF; what = "rho at its largest"; end
      16: begin cfg.half_width_min = 27'hFFF; what = "h_min just below 1/16"; end
      default: begin cfg.half_width_min = 0; what = "h_min = 0"; end
    endcase
    return cfg;
  endfunction

  localparam int IllegalKinds = 18;

  // the legal ends of every rule, each committed alone while disabled
  function cfi_das_cfg_t edge_set(cfi_das_cfg_t base, int kind);
    cfi_das_cfg_t cfg;
    cfg = base;
    case (kind)
      0: cfg.channels = 4;
      1: cfg.channels = 64;
      2: cfg.samples = 64;
      3: cfg.samples = 2048;
      4: cfg.lines = 1;
      5: cfg.lines = 16;
      6: cfg.depth = 16;
      7: cfg.depth = 2048;
      8: cfg.rho = RhoMax;
      9: cfg.half_width_min = HalfWidthMin;
      default: begin
        cfg.alpha = '1;
        cfg.shift = '1;
        cfg.mask = '0;
      end
    endcase
    return cfg;
  endfunction

  task refused();
    cfi_das_cfg_t base;
    logic [31:0] data;
    bit slverr;
    base = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    setup(base);
    send_firings(base, 1);
    env.wait_drained();
    for (int enabled = 1; enabled >= 0; enabled--) begin
      if (enabled) env.enable();
      else env.disable_block();
      for (int kind = 0; kind < IllegalKinds; kind++) begin
        string what;
        env.program_cfg(illegal(base, kind, what));
        env.set_control(!enabled, 1'b1, slverr);
        if (slverr !== 1'b1) error($sformatf("refused: commit of %s completed without PSLVERR", what));
        env.read(RegControl, data);
        if (data[CtrlEnableBit] !== 1'(enabled) || data[CtrlCommitBit] !== 1'b0)
          error($sformatf("refused: CONTROL %08h after the refused commit of %s, ENABLE %0d expected", data, what,
                          enabled));
        expect_irq(IrqConfig, 1, what);
        env.write_reg(RegIrqStatus, 32'h1 << IrqConfig);
        env.program_cfg(base);
        if (enabled && kind % 6 == 0) begin
          // the active set is unchanged: a firing still has the old shape
          send_firings(base, 1);
          env.wait_drained();
          check_length(base, what);
        end
      end
    end

    // the legal ends of each rule are taken
    env.disable_block();
    for (int kind = 0; kind < 11; kind++) begin
      env.program_cfg(edge_set(base, kind));
      env.set_control(1'b0, 1'b1, slverr);
      if (slverr !== 1'b0) error($sformatf("refused: the legal edge set %0d was refused", kind));
    end
    env.program_cfg(base);
    env.commit();
    env.enable();
    send_firings(base, 1);
    env.wait_drained();
    check_length(base, "after the edge sets");
    expect_counter(RegFiringsDone, 1 + IllegalKinds / 6 + 1, "refused");
  endtask

  task enable_commit();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    logic [31:0] data;
    bit slverr;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    second_set = cfi_das_tb_cfg::fixed(12, 80, 3, 20);
    load(first_set);
    load(second_set, GeometryLinear, 50);
    env.program_cfg(first_set);
    env.commit();
    env.program_cfg(second_set);
    env.coverage.sample_race(RaceEnableAndCommit);
    env.set_control(1'b1, 1'b1, slverr);
    env.wait_cycles(20);
    env.read(RegControl, data);
    if (data[CtrlCommitBit] !== 1'b1)
      error($sformatf("enable and commit: CONTROL %08h, the request must wait", data));
    expect_status(StatusCommitBit, 1, "enable and commit before the first start");
    send_firings(second_set, 2, 50);
    env.wait_drained();
    expect_status(StatusCommitBit, 0, "enable and commit after the first start");
    check_length(second_set, "enable and commit");
  endtask

  task shadow_illegal();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    bit slverr;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    second_set = cfi_das_tb_cfg::fixed(16, 64, 1, 32);
    load(first_set);
    load(second_set, GeometryLinear, 80);
    env.start_with(first_set);
    send_firings(first_set, 1);
    env.wait_drained();
    env.program_cfg(second_set);
    env.commit();
    expect_status(StatusCommitBit, 1, "request pending");

    // a shadow write that makes the set illegal refuses the pending request
    env.coverage.sample_race(RaceShadowMakesIllegal);
    env.write_reg(RegSamples, 32'd4000);
    expect_status(StatusCommitBit, 0, "pending request made illegal");
    expect_irq(IrqConfig, 1, "pending request made illegal");
    env.write_reg(RegSamples, 32'(second_set.samples));
    send_firings(first_set, 1);
    env.wait_drained();
    check_length(first_set, "after the refused request");

    // A shadow write that keeps the set legal leaves the request to apply. A firing start in the cycle after
    // that write takes the active set, because the legality register still describes the old shadows.
    env.commit();
    env.coverage.sample_race(RaceStartAfterShadowWrite);
    race_firing_start(first_set, 0, -1, RegDepth, 32'd48, slverr);
    env.wait_drained();
    check_length(first_set, "firing start in the cycle after a shadow write");
    expect_status(StatusCommitBit, 1, "request kept over a firing start after a shadow write");
    second_set.depth = 48;
    send_firings(second_set, 1, 80);
    env.wait_drained();
    check_length(second_set, "after a legal shadow write under a request");
  endtask

  task back_to_back();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    cfi_das_cfg_t third_set;
    bit slverr;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16);
    second_set = cfi_das_tb_cfg::fixed(4, 64, 1, 16);
    third_set = cfi_das_tb_cfg::fixed(16, 64, 2, 20);
    load(first_set);
    load(second_set, GeometryLinear, 20);
    load(third_set, GeometryLinear, 40);
    env.start_with(first_set);
    send_firings(first_set, 1);

    // two requests before a firing start: the shadows at the start apply
    env.program_cfg(second_set);
    env.commit();
    env.program_cfg(third_set);
    env.commit();
    env.coverage.sample_race(RaceCommitBehindCommit);
    send_firings(third_set, 1, 40);
    env.wait_drained();
    check_length(third_set, "two requests before a start");

    // a COMMIT write on the edge of a start that applies an earlier request: both apply in turn
    env.program_cfg(second_set);
    env.commit();
    env.coverage.sample_race(RaceCommitAtStart);
    race_firing_start(second_set, 20, 0, RegControl, 32'h3, slverr);
    env.wait_drained();
    check_length(second_set, "commit on the edge of a start");
    expect_status(StatusCommitBit, 1, "request written on the edge of a start");
    send_firings(second_set, 1, 20);
    env.wait_drained();
    expect_status(StatusCommitBit, 0, "second request applied");

    // a shadow write on the edge a request applies lands afterwards and waits
    env.program_cfg(first_set);
    env.commit();
    env.coverage.sample_race(RaceShadowAtCommit);
    race_firing_start(first_set, 0, 0, RegLines, 32'd1, slverr);
    env.wait_drained();
    check_length(first_set, "shadow write on the edge of a start");
    first_set.lines = 1;
    env.commit();
    send_firings(first_set, 1);
    env.wait_drained();
    check_length(first_set, "shadow written on the edge of a start, committed later");

    // ENABLE cleared with a request pending: it applies on the next edge
    env.program_cfg(second_set);
    env.commit();
    env.disable_block();
    expect_status(StatusCommitBit, 0, "ENABLE cleared with a request pending");
    env.enable();
    send_firings(second_set, 1, 20);
    env.wait_drained();
    check_length(second_set, "request applied by clearing ENABLE");
  endtask

  task body();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "boundary";
    env.sink.ready_percent = arg("ready", 100);
    case (name)
      "boundary": boundary();
      "refused": refused();
      "enable_commit": enable_commit();
      "shadow_illegal": shadow_illegal();
      "back_to_back": back_to_back();
      default: error($sformatf("commit: no case %s", name));
    endcase
  endtask

endclass
