// Back-to-back firings with the output unstalled: no input stall while R <= W, with TREADY checked high on
// every edge of the run, one sample every P cycles within a firing, and exactly R - W stall cycles a firing
// in the steady state when R > W.
class cfi_das_test_throughput extends cfi_das_test_base;

  // the first firings fill the pipeline, so the steady state is checked from the third one on
  localparam int SteadyFrom = 3;

  function cfi_das_cfg_t draw(cfi_das_tb_relation_e relation);
    cfi_das_tb_cfg random_cfg;
    random_cfg = new();
    random_cfg.max_beats = arg("max_beats", 2048);
    random_cfg.max_reads = arg("max_reads", 4096);
    random_cfg.relation = relation;
    if (!random_cfg.randomize()) error("throughput: configuration randomize failed");
    return random_cfg.value();
  endfunction

  // spacing of the firings' last beats beyond W
  function void check_stalls(cfi_das_cfg_t cfg);
    int expected;
    int beats;
    int steady;
    expected = cfi_das_tb_timing::stall_of(cfg);
    beats = cfi_das_tb_cfg::beats(cfg);
    steady = 0;
    for (int i = 1; i < env.last_beat_cycles.size(); i++) begin
      longint stall;
      stall = env.last_beat_cycles[i] - env.last_beat_cycles[i-1] - beats;
      $display("throughput: firing %0d stalled %0d cycles, R - W = %0d", i, stall, expected);
      if (stall > expected)
        error($sformatf("throughput: firing %0d stalled %0d cycles, at most R - W = %0d", i, stall, expected));
      if (i >= SteadyFrom - 1) begin
        if (stall != expected)
          error($sformatf("throughput: firing %0d stalled %0d cycles in the steady state, R - W = %0d", i, stall,
                          expected));
        else steady++;
      end
    end
    if (steady == 0) error("throughput: no firing reached the steady state, send more firings");
  endfunction

  // Sets committed behind back-to-back firings with the output unstalled. A commit that lowers W below the R
  // of the firing before it stalls the input once, by at most R_old - W_new, and no commit stalls otherwise.
  task reshape();
    cfi_das_cfg_t sets[$];
    int firsts[$];
    int widths[$];
    int per_set;
    sets.push_back(cfi_das_tb_cfg::fixed(16, 256, 4, 256, 0));
    sets.push_back(cfi_das_tb_cfg::fixed(8, 128, 2, 128, 1));
    sets.push_back(cfi_das_tb_cfg::fixed(64, 64, 2, 128, 0));
    sets.push_back(cfi_das_tb_cfg::fixed(32, 96, 3, 100, 1));
    firsts = '{0, 20, 40, 60};
    per_set = 3;
    foreach (sets[i]) load(sets[i], GeometryLinear, firsts[i]);
    env.sink.ready_percent = 100;
    env.start_with(sets[0]);
    foreach (sets[i]) begin
      if (i > 0) begin
        while (env.first_beat_cycles.size() < per_set * i) env.wait_cycles(1);
        env.program_cfg(sets[i]);
        env.commit();
      end
      send_firings(sets[i], per_set, firsts[i], DataSmall);
      repeat (per_set) widths.push_back(cfi_das_tb_cfg::beats(sets[i]));
    end
    env.wait_drained();

    // the stall lands on the first or second firing of the new set, where the old set's read still holds a half
    for (int i = 0; i < sets.size(); i++) begin
      longint stall;
      int bound;
      stall = 0;
      for (int n = per_set * i; n < per_set * (i + 1); n++)
        if (n > 0 && n < env.last_beat_cycles.size())
          stall += env.last_beat_cycles[n] - env.last_beat_cycles[n-1] - widths[n];
      bound = i == 0 ? 0 : cfi_das_tb_cfg::reads(sets[i-1]) - cfi_das_tb_cfg::beats(sets[i]);
      if (bound < 0) bound = 0;
      $display("throughput: commit to %s, %0d stall cycles over its firings, at most R_old - W_new = %0d",
               cfi_das_tb_cfg::text(sets[i]), stall, bound);
      if (stall > bound) error($sformatf("throughput: commit to set %0d stalled %0d cycles, at most %0d", i, stall,
                                         bound));
    end
    if (env.scoreboard.firings_seen != per_set * sets.size())
      error($sformatf("throughput: reshape, %0d firings out, %0d sent", env.scoreboard.firings_seen,
                      per_set * sets.size()));
  endtask

  task body();
    cfi_das_cfg_t cfg;
    string relation;
    int count;
    longint stalls;
    longint start;
    longint edges;
    longint checked_before;
    cfi_das_tb_geometry_e kind;
    if ($test$plusargs("reshape")) begin
      reshape();
      return;
    end
    if ($value$plusargs("relation=%s", relation)) begin
      cfg = draw(relation == "over" ? RelationOver : relation == "equal" ? RelationEqual : RelationUnder);
      cfg.page = 1'($urandom_range(0, 1));
    end else
      cfg = cfi_das_tb_cfg::fixed(arg("channels", 16), arg("samples", 256), arg("lines", 4), arg("depth", 256));
    count = arg("count", cfi_das_tb_timing::unstalled(cfg) ? 3 : 6);
    kind = cfi_das_tb_geometry_e'(arg("geometry", GeometryLinear));
    $display("throughput: %s, P=%0d, %0d firings", cfi_das_tb_cfg::text(cfg), cfi_das_tb_cfg::passes(cfg), count);

    env.sink.ready_percent = 100;
    env.driver.gap_percent = 0;
    setup(cfg, kind);
    env.wait_cycles(20);
    env.clear_spacing();
    send_firings(cfg, count, 0, DataSmall);
    while (env.in_accepted == 0) env.wait_cycles(1);
    stalls = env.in_stalls;
    start = env.cycle;
    checked_before = env.ready_check.whole_run_edges;
    if (cfi_das_tb_timing::unstalled(cfg)) env.ready_check.whole_run = 1;
    env.wait_stream_idle();
    env.ready_check.whole_run = 0;
    stalls = env.in_stalls - stalls;
    edges = env.ready_check.whole_run_edges - checked_before;
    env.wait_drained();

    $display("throughput: C=%0d N_in=%0d M=%0d N_out=%0d W=%0d R=%0d P=%0d: %0d firings, %0d cycles from the first beat to the last sample, %0d input stall cycles, at most %0d",
             cfg.channels, cfg.samples, cfg.lines, cfg.depth, cfi_das_tb_cfg::beats(cfg),
             cfi_das_tb_cfg::reads(cfg), cfi_das_tb_cfg::passes(cfg), count, env.cycle - start, stalls,
             count * cfi_das_tb_timing::stall_of(cfg));
    $display("throughput: output spacing within firings %0d to %0d cycles, one sample every %0d stated",
             env.spacing_min, env.spacing_max, cfi_das_tb_cfg::passes(cfg));
    if (env.scoreboard.firings_seen != count)
      error($sformatf("throughput: %0d firings out, %0d sent", env.scoreboard.firings_seen, count));
    if (cfi_das_tb_timing::unstalled(cfg)) begin
      if (stalls != 0) error($sformatf("throughput: %0d input stall cycles with R <= W", stalls));
      if (edges == 0) error("throughput: TREADY was not checked through the run");
      $display("throughput: TREADY checked high on %0d edges", edges);
      if (env.spacing_max != cfi_das_tb_cfg::passes(cfg) || env.spacing_min != cfi_das_tb_cfg::passes(cfg))
        error($sformatf("throughput: output samples %0d to %0d cycles apart within a firing, %0d stated",
                        env.spacing_min, env.spacing_max, cfi_das_tb_cfg::passes(cfg)));
    end
    check_stalls(cfg);
  endtask

endclass
