// solve and hold times of the eigen solver chapter, with J(K) of the Rayleigh-Ritz chapter
class cfi_ecf_tb_timing;

  localparam int SolveTarget = 8192;
  localparam int LatencyMargin = 64;

  static function int jacobi_time(int vectors);
    if (vectors <= 2) return 189;
    if (vectors <= 4) return 572;
    if (vectors <= 6) return 974;
    return 1365;
  endfunction

  static function int iteration(int frames, int vectors);
    return vectors * frames + (vectors * vectors + 113 * vectors - 74) / 2;
  endfunction

  static function int solve_time(int frames, int vectors, int iters);
    return 2 * frames + 27 + iters * iteration(frames, vectors) + vectors * frames + vectors * (vectors + 1) / 2 +
        vectors * vectors + jacobi_time(vectors);
  endfunction

  static function int hold_time(int frames, int vectors, int iters);
    return frames + 1 + iters * iteration(frames, vectors) + vectors * frames;
  endfunction

  static function int solve_of(cfi_ecf_cfg_t cfg);
    return solve_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters));
  endfunction

  // steady-state input stall of one block, one solve every T cycles
  static function int block_stall(cfi_ecf_cfg_t cfg);
    int stall;
    stall = solve_of(cfg) - int'(cfg.frames) * int'(cfg.pixels);
    return stall > 0 ? stall : 0;
  endfunction

  // from the edge that accepts the last beat to the edge that presents the first output beat
  static function int latency_bound(cfi_ecf_cfg_t cfg);
    return int'(cfg.frames) * int'(cfg.pixels) + solve_of(cfg) + int'(cfg.frames) + LatencyMargin;
  endfunction

  static function bit unstalled(cfi_ecf_cfg_t cfg);
    return solve_of(cfg) <= int'(cfg.frames) * int'(cfg.pixels);
  endfunction

endclass
