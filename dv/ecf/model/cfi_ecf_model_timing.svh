// cycle counts of the eigen solver chapter, with J(K) of the Rayleigh-Ritz chapter
class cfi_ecf_timing;

  // J(K), from the start pulse to the done pulse of the Rayleigh-Ritz unit
  static function int jacobi_time(int vectors);
    if (vectors <= 2) return 154;
    if (vectors <= 4) return 572;
    if (vectors <= 6) return 1164;
    return 1897;
  endfunction

  static function int iteration(int frames, int vectors);
    return vectors * frames + (vectors * vectors + 113 * vectors - 74) / 2;
  endfunction

  // T(N, K, I), from the edge that writes the last column to the publication edge
  static function int solve_time(int frames, int vectors, int iters);
    return 2 * frames + 27 + iters * iteration(frames, vectors) + vectors * frames + vectors * (vectors + 1) / 2 +
        vectors * vectors + jacobi_time(vectors);
  endfunction

  // Hold(N, K, I), from the edge that writes the last column to the edge that frees the correlation store
  static function int hold_time(int frames, int vectors, int iters);
    return frames + 1 + iters * iteration(frames, vectors) + vectors * frames;
  endfunction

  static function int solve_of(cfi_ecf_cfg_t cfg);
    return solve_time(int'(cfg.frames), int'(cfg.vectors), int'(cfg.iters));
  endfunction

endclass
