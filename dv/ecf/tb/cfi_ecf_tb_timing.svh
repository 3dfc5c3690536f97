// the interface chapter's throughput and latency figures, on the model's T(N, K, I)
class cfi_ecf_tb_timing;

  localparam int SolveTarget = 8192;

  // latency bound S + T(N, K, I) + N + LatencyMargin
  localparam int LatencyMargin = 64;

  static function int solve_of(cfi_ecf_cfg_t cfg);
    return cfi_ecf_timing::solve_of(cfg);
  endfunction

  static function int hold_of(cfi_ecf_cfg_t cfg);
    return cfi_ecf_timing::hold_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters));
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
