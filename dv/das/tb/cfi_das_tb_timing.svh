// throughput and latency figures of the interface chapter
class cfi_das_tb_timing;

  localparam int LatencyBound = 128;

  static function int stall_of(cfi_das_cfg_t cfg);
    int stall;
    stall = cfi_das_tb_cfg::reads(cfg) - cfi_das_tb_cfg::beats(cfg);
    return stall > 0 ? stall : 0;
  endfunction

  static function bit unstalled(cfi_das_cfg_t cfg);
    return cfi_das_tb_cfg::reads(cfg) <= cfi_das_tb_cfg::beats(cfg);
  endfunction

endclass
