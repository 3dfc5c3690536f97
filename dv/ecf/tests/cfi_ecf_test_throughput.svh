// back-to-back blocks with the output unstalled: no input stall while T(N, K, I) <= P·N, and T - P·N per
// block otherwise
class cfi_ecf_test_throughput extends cfi_ecf_test_base;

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

  task body();
    cfi_ecf_cfg_t cfg;
    int count;
    int size;
    longint stalls;
    longint first_beat;
    int expected_stall;
    count = arg("count", 4);
    if ($test$plusargs("random")) cfg = draw(!$test$plusargs("stalled"));
    else begin
      cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 32), arg("pixels", 512), arg("vectors", 8), arg("iters", 8),
                                  arg("rank", 4));
      cfg.gain = 4'd1;
    end
    size = int'(cfg.frames) * int'(cfg.pixels);
    expected_stall = cfi_ecf_tb_timing::block_stall(cfg);
    $display("throughput: %s, S=%0d, T=%0d, hold=%0d, stall per block %0d",
             cfi_ecf_cfg_string(cfg), size, cfi_ecf_tb_timing::solve_of(cfg),
             cfi_ecf_tb_timing::hold_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters)), expected_stall);
    env.sink.ready_percent = 100;
    env.driver.gap_percent = 0;
    env.setup(cfg, 1);
    send_blocks(cfg, count);
    while (env.in_accepted == 0) env.wait_cycles(1);
    stalls = env.in_stalls;
    first_beat = env.cycle;
    env.wait_stream_idle();
    stalls = env.in_stalls - stalls;
    $display("throughput: %0d blocks in %0d cycles, %0d stall cycles", count, env.cycle - first_beat, stalls);
    if (cfi_ecf_tb_timing::unstalled(cfg)) begin
      if (stalls != 0) error($sformatf("throughput: TREADY low for %0d cycles with T <= P·N", stalls));
    end else begin
      // steady state from the third block on, from the spacing of complete blocks
      if (stalls > longint'(count) * expected_stall)
        error($sformatf("throughput: %0d stall cycles over %0d blocks, at most %0d each", stalls, count,
                        expected_stall));
      for (int i = 2; i < env.complete_cycles.size(); i++) begin
        longint stall;
        stall = env.complete_cycles[i] - env.complete_cycles[i-1] - size;
        $display("throughput: block %0d stalled %0d cycles, %0d stated", i, stall, expected_stall);
        if (stall > expected_stall) error($sformatf("throughput: block %0d stalled %0d cycles, %0d stated", i, stall,
                                                    expected_stall));
      end
    end
    env.wait_drained();
  endtask

endclass
