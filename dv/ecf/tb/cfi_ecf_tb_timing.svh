// Solve and hold times from the eigen solver chapter. The Rayleigh-Ritz chapter gives no figure for the
// Jacobi time J(K), so tests take J(K) at the most that the solve-time target leaves for K = 8 (1,435
// cycles); a latency bound built on it is the loosest the target allows.
class cfi_ecf_tb_timing;

  localparam int JacobiBound = 1435;
  localparam int SolveTarget = 8192;
  localparam int LatencyMargin = 64;

  static function int iteration(int frames, int vectors);
    return vectors * frames + vectors * vectors + 63 * vectors - 36;
  endfunction

  static function int solve_time(int frames, int vectors, int iters, int jacobi = JacobiBound);
    return 2 * frames + 33 + iters * iteration(frames, vectors) + vectors * frames + vectors * (vectors + 1) / 2
        + vectors * vectors + jacobi;
  endfunction

  static function int hold_time(int frames, int vectors, int iters);
    return frames + 2 + iters * iteration(frames, vectors) + vectors * frames;
  endfunction

  static function int solve_of(cfi_ecf_cfg_t cfg);
    return solve_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters));
  endfunction

  // steady-state input stall of one block
  static function int block_stall(cfi_ecf_cfg_t cfg);
    int stall;
    stall = hold_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters)) + int'(cfg.frames) -
        int'(cfg.frames) * int'(cfg.pixels);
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
