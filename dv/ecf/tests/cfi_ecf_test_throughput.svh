// back-to-back blocks with the output unstalled: no input stall while T(N, K, I) <= P·N, and exactly
// T - P·N per block in steady state otherwise
class cfi_ecf_test_throughput extends cfi_ecf_test_base;

  // the first stall comes at the fourth or fifth block, so steady state needs six
  localparam int SteadyBlocks = 6;

  cfi_ecf_tb_cfg random_cfg;

  function cfi_ecf_cfg_t draw(bit unstalled);
    cfi_ecf_cfg_t cfg;
    random_cfg = new();
    random_cfg.max_samples = arg("max_samples", BlockMax);
    for (int attempt = 0; attempt < 200; attempt++) begin
      if (!random_cfg.randomize()) error("configuration randomize failed");
      cfg = random_cfg.value();
      if (cfi_ecf_tb_timing::unstalled(cfg) == unstalled) return cfg;
    end
    error("no configuration drawn with the asked solve time");
    return cfg;
  endfunction

  // a legal set with T(N, K, I) = P·N, searched from N and K upwards, I from 1
  function cfi_ecf_cfg_t solve_equals_block(int frames_from, int vectors_from);
    for (int step = 0; step <= FramesMax - FramesMin; step++) begin
      int frames;
      frames = FramesMin + (frames_from - FramesMin + step) % (FramesMax - FramesMin + 1);
      for (int vector_step = 0; vector_step <= VectorsMax - VectorsMin; vector_step++) begin
        int vectors;
        vectors = VectorsMin + (vectors_from - VectorsMin + vector_step) % (VectorsMax - VectorsMin + 1);
        if (vectors > frames - 2) continue;
        for (int iters = ItersMin; iters <= ItersMax; iters++) begin
          int cycles;
          int pixels;
          cycles = cfi_ecf_timing::solve_time(frames, vectors, iters);
          if (cycles % frames != 0) continue;
          pixels = cycles / frames;
          if (pixels < PixelsMin || pixels > PixelsMax || cycles > BlockMax) continue;
          return cfi_ecf_tb_cfg::fixed(frames, pixels, vectors, iters, vectors - 2);
        end
      end
    end
    error("no legal set with T(N, K, I) = P·N");
    return cfi_ecf_tb_cfg::fixed(frames_from, 512, vectors_from, 1, 0);
  endfunction

  // spacing of block completions: never more than T - P·N apart beyond P·N, and exactly that from the block
  // after the first one that stalls
  function void check_stalls(int size, int expected_stall);
    int first_stalled;
    int exact;
    first_stalled = -1;
    exact = 0;
    for (int i = 1; i < env.complete_cycles.size(); i++) begin
      longint stall;
      stall = env.complete_cycles[i] - env.complete_cycles[i-1] - size;
      $display("throughput: block %0d stalled %0d cycles, %0d stated", i, stall, expected_stall);
      if (stall > expected_stall)
        error($sformatf("throughput: block %0d stalled %0d cycles, at most %0d", i, stall, expected_stall));
      if (first_stalled >= 0) begin
        if (stall != expected_stall)
          error($sformatf("throughput: block %0d stalled %0d cycles in steady state, %0d stated", i, stall,
                          expected_stall));
        else exact++;
      end else if (stall > 0) first_stalled = i;
    end
    if (env.complete_cycles.size() < SteadyBlocks)
      $display("throughput: steady-state stall not checked, fewer than %0d blocks", SteadyBlocks);
    else if (exact == 0) error("throughput: no block reached the steady state, send more blocks");
    else $display("throughput: %0d blocks in steady state, block %0d the first to stall", exact, first_stalled);
  endfunction

  task body();
    cfi_ecf_cfg_t cfg;
    int count;
    int size;
    longint stalls;
    longint first_beat;
    longint steady_before;
    longint steady_edges;
    int expected_stall;
    count = arg("count", 4);
    if ($test$plusargs("random")) cfg = draw(!$test$plusargs("stalled"));
    else if ($test$plusargs("solve_equals_block")) cfg = solve_equals_block(arg("frames", 16), arg("vectors", 6));
    else begin
      cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 32), arg("pixels", 512), arg("vectors", 8), arg("iters", 8),
                                  arg("rank", 4));
      cfg.gain = 4'd1;
    end
    size = int'(cfg.frames) * int'(cfg.pixels);
    expected_stall = cfi_ecf_tb_timing::block_stall(cfg);
    $display("throughput: %s, S=%0d, T=%0d, hold=%0d, stall per block %0d", cfi_ecf_cfg_string(cfg), size,
             cfi_ecf_tb_timing::solve_of(cfg), cfi_ecf_tb_timing::hold_of(cfg), expected_stall);
    if ($test$plusargs("solve_equals_block") && cfi_ecf_tb_timing::solve_of(cfg) != size)
      error("throughput: T(N, K, I) differs from P·N");
    env.sink.ready_percent = 100;
    env.driver.gap_percent = 0;
    env.setup(cfg, 1);
    send_blocks(cfg, count);
    while (env.in_accepted == 0) env.wait_cycles(1);
    stalls = env.in_stalls;
    first_beat = env.cycle;
    steady_before = env.ready_check.steady_edges;
    env.wait_stream_idle();
    stalls = env.in_stalls - stalls;
    steady_edges = env.ready_check.steady_edges - steady_before;
    $display("throughput: %0d blocks in %0d cycles, %0d stall cycles, steady-state rule on %0d edges", count,
             env.cycle - first_beat, stalls, steady_edges);
    if (cfi_ecf_tb_timing::unstalled(cfg)) begin
      if (stalls != 0) error($sformatf("throughput: TREADY low for %0d cycles with T <= P·N", stalls));
      if (steady_edges < env.cycle - first_beat)
        error($sformatf("throughput: steady-state rule on %0d of %0d edges", steady_edges, env.cycle - first_beat));
    end else begin
      if (stalls > longint'(count) * expected_stall)
        error($sformatf("throughput: %0d stall cycles over %0d blocks, at most %0d each", stalls, count,
                        expected_stall));
      check_stalls(size, expected_stall);
    end
    env.wait_drained();
  endtask

endclass
