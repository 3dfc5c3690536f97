// Rounds of random sets on alternating pages, each committed while enabled so that it applies at a firing
// start, with random geometry, data, first lines, group bits, masks, backpressure and gaps, and now and then a
// firing cut short, a first line past the table or stray beats. With +edge_grid=N, N % of the rounds put the
// array coordinates and the apertures on one grid, so that some channels fall exactly on an aperture edge.
class cfi_das_test_random extends cfi_das_test_base;

  cfi_das_tb_cfg random_cfg;
  int cumulative[$];
  bit exact;
  int good_firings;
  int dropped_firings;
  bit groups[$];

  function cfi_das_cfg_t draw();
    cfi_das_cfg_t cfg;
    if (!random_cfg.randomize()) error("configuration randomize failed");
    cfg = random_cfg.value();
    return cfg;
  endfunction

  // firings out once the rounds up to and including the given one are out
  function int good_through(int round);
    if (round < 0 || cumulative.size() == 0) return 0;
    return cumulative[round < cumulative.size() ? round : cumulative.size() - 1];
  endfunction

  bit traffic_done;

  // Register traffic beside the firings: reads of every kind, interrupt enables, W1C, read-only and unmapped
  // writes. Counters are not cleared here, so the end counts stay exact, and LINE_PAGE is left to the loads.
  task register_traffic();
    int offsets[$];
    offsets = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegChannels, RegSamples, RegLines,
                RegDepth, RegRho, RegAlpha, RegHalfWidth, RegShift, RegPage, RegMaskLo, RegMaskHi, RegFiringsDone,
                RegFiringsDropped, RegStrayBeats, RegSaturated, RegLinePage};
    while (!traffic_done) begin
      logic [31:0] data;
      bit slverr;
      env.wait_cycles($urandom_range(20, 300));
      case ($urandom_range(0, 9))
        0, 1, 2, 3: env.read(offsets[$urandom_range(0, offsets.size() - 1)], data);
        4: env.write_reg(RegIrqEnable, $urandom);
        5: env.write_reg(RegIrqStatus, $urandom);
        6: env.write($urandom_range(0, 1) ? RegId : RegStatus, $urandom, 4'hF, slverr);
        7: env.write(16'h0100 + 4 * $urandom_range(0, 15), $urandom, 4'hF, slverr);
        8: env.read(cfi_das_tb_env::position_addr($urandom_range(0, 1), $urandom_range(0, 63), $urandom_range(0, 2)),
                    data);
        default: begin
          // an entry written on both pages, since a load may switch LINE_PAGE before this read
          int entries[$];
          foreach (env.line_written[key])
            if (key < LineEntries && env.line_written.exists(key + LineEntries)) entries.push_back(key);
          if (entries.size() > 0)
            env.read(cfi_das_tb_env::line_addr(entries[$urandom_range(0, entries.size() - 1)], $urandom_range(0, 11)),
                     data);
        end
      endcase
    end
  endtask

  task body();
    int rounds;
    int faults;
    int disables;
    int edge_grid;
    int ties;
    bit enabled;
    cfi_das_cfg_t last_cfg;
    int last_first;
    rounds = arg("rounds", 6);
    faults = arg("faults", 15);
    disables = arg("disables", 0);
    edge_grid = arg("edge_grid", 0);
    ties = 0;
    exact = 1;
    random_cfg = new();
    random_cfg.max_beats = arg("max_beats", 1024);
    random_cfg.max_reads = arg("max_reads", 1024);
    env.write_reg(RegIrqEnable, 32'h3F);
    if (arg("registers", 1))
      fork
        register_traffic();
      join_none
    for (int round = 0; round < rounds; round++) begin
      cfi_das_cfg_t cfg;
      cfi_das_tb_geometry_e kind;
      cfi_das_tb_window_e window;
      cfi_das_tb_page page;
      int first;
      int count;
      int good;
      real fit;

      // The page of two rounds ago is free once the last round's commit has applied and its own firings are
      // out, so the source drains first.
      env.wait_stream_idle();
      while (env.scoreboard.firings_seen < good_through(round - 2)) env.wait_cycles(16);
      // every second round pairs the two channel slots, where the record allows it
      random_cfg.min_channels = round % 2 == 1 && random_cfg.max_beats >= 9 * SamplesMin ? 36 : ChannelsMin;
      cfg = draw();
      cfg.page = 1'(round % 2);
      kind = cfi_das_tb_geometry_e'($urandom_range(GeometryLinear, GeometryRandom));
      window = cfi_das_tb_window_e'($urandom_range(WindowRect, WindowRandom));
      first = $urandom_range(0, LineEntries - int'(cfg.lines));
      fit = cfi_das_tb_fixed::uniform(0.6, 1.3);

      // The grid takes the regular array kinds only, whose array coordinates have one pitch, and windows whose
      // last entry is not zero, so that a channel kept on the edge changes the sample.
      if (edge_grid > 0 && $urandom_range(0, 99) < edge_grid) begin
        longint grid;
        kind = cfi_das_tb_geometry_e'($urandom_range(GeometryLinear, GeometryConvex));
        case ($urandom_range(0, 2))
          0: window = WindowRect;
          1: window = WindowHamming;
          default: window = WindowRandom;
        endcase
        page = cfi_das_tb_geometry::physical(kind, cfg, first, window, fit);
        grid = cfi_das_tb_geometry::edge_grid(page, int'(cfg.channels), first, int'(cfg.lines));
        cfg.alpha = 16'h2000;
        cfg.half_width_min = HalfWidthW'(grid * $urandom_range(2, 16));
        ties += env.coverage.sample_edges(cfg, page, first);
      end else begin
        page = cfi_das_tb_geometry::physical(kind, cfg, first, window, fit);
      end
      $display("random: round %0d %s, lines from %0d, %s", round, cfi_das_tb_cfg::text(cfg), first, page.label);
      env.load_for(cfg, page, first);
      env.program_cfg(cfg);
      env.commit();
      if (!enabled) env.enable();
      enabled = 1;

      count = $urandom_range(1, 3);
      good = 0;
      for (int n = 0; n < count; n++) begin
        int choice;
        choice = $urandom_range(0, 99);
        if (choice < faults / 3) begin
          env.send_firing(cfg, first, DataRandom, 1'b1, $urandom_range(1, cfi_das_tb_cfg::beats(cfg) - 1));
          dropped_firings++;
        end else if (choice < 2 * faults / 3 && cfg.lines > 1) begin
          env.send_firing(cfg, LineEntries - int'(cfg.lines) + $urandom_range(1, int'(cfg.lines) - 1), DataRandom,
                          1'b0);
          dropped_firings++;
        end else begin
          bit group;
          group = 1'($urandom_range(0, 1));
          env.send_firing(cfg, first, cfi_das_tb_data_e'($urandom_range(DataRandom, DataImpulse)), group);
          groups.push_back(group);
          good++;
          if (choice < faults) send_stray($urandom_range(1, 6));
        end
      end
      cumulative.push_back(good_through(round - 1) + good);
      good_firings += good;
      last_cfg = cfg;
      last_first = first;

      // ENABLE cleared at a random point of the round's traffic, which may drop a firing of any kind, so the
      // end counts are left to the model
      if ($urandom_range(0, 99) < disables) begin
        env.wait_cycles($urandom_range(1, cfi_das_tb_cfg::beats(cfg) * count));
        env.disable_block();
        env.driver.flush();
        env.wait_drained();
        enabled = 0;
        exact = 0;
        foreach (cumulative[i])
          if (cumulative[i] > env.scoreboard.firings_seen) cumulative[i] = env.scoreboard.firings_seen;
      end
    end

    // a firing cut short at the very end is only dropped by the next start
    if (!enabled) env.enable();
    env.send_firing(last_cfg, last_first, DataRandom, 1'b0);
    groups.push_back(1'b0);
    good_firings++;
    env.wait_drained();
    traffic_done = 1;
    env.wait_cycles(400);
    if (edge_grid > 0) begin
      $display("random: %0d channels on an aperture edge inside their record over the grid rounds", ties);
      if (ties == 0) error("random: the grid rounds put no channel on an aperture edge");
    end
    if (!exact) begin
      $display("random: ENABLE cleared in some rounds, %0d firings out, counters checked by the model only",
               env.scoreboard.firings_seen);
      return;
    end
    if (env.scoreboard.firings_seen != good_firings)
      error($sformatf("random: %0d firings out, %0d complete firings sent", env.scoreboard.firings_seen,
                      good_firings));
    foreach (groups[i])
      if (i < env.scoreboard.groups.size() && env.scoreboard.groups[i] !== groups[i])
        error($sformatf("random: firing %0d out with group bit %b, sent with %b", i, env.scoreboard.groups[i],
                        groups[i]));
    expect_counter(RegFiringsDone, good_firings, "random");
    expect_counter(RegFiringsDropped, dropped_firings, "random");
    $display("random: %0d rounds, %0d firings out, %0d dropped", rounds, good_firings, dropped_firings);
  endtask

endclass
