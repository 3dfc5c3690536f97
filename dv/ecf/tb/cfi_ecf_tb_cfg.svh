class cfi_ecf_tb_cfg;

  rand int unsigned frames;
  rand int unsigned pixels;
  rand int unsigned vectors;
  rand int unsigned iters;
  rand bit adaptive;
  rand int unsigned rank;
  rand int unsigned rank_min;
  rand int unsigned rank_max;
  rand int unsigned tau;
  rand bit warm;
  rand bit page;
  rand int unsigned gain;

  // size knobs of a test
  int unsigned max_samples = BlockMax;
  int unsigned min_samples = 0;
  int unsigned max_iters = ItersMax;

  // every field has a range of its own, so no sum or product here can wrap in a 32-bit solver
  constraint legal_c {
    frames inside {[FramesMin : FramesMax]};
    pixels inside {[PixelsMin : PixelsMax]};
    frames * pixels <= BlockMax;
    vectors inside {[VectorsMin : VectorsMax]};
    vectors + 2 <= frames;
    iters inside {[ItersMin : ItersMax]};
    rank inside {[0 : VectorsMax - 2]};
    rank_min inside {[0 : VectorsMax - 2]};
    rank_max inside {[0 : VectorsMax - 2]};
    rank <= vectors - 2;
    rank_min <= vectors - 2;
    rank_max <= vectors - 2;
    rank_min <= rank_max;
    tau < 65536;
    gain < 16;
  }

  constraint size_c {
    frames * pixels <= max_samples;
    frames * pixels >= min_samples;
    iters <= max_iters;
  }

  // Shapes are drawn through classes rather than dist, so that a solver which fixes each dist on its own
  // cannot pick two weights that the block size rules out together
  rand int unsigned frames_class;
  rand int unsigned pixels_class;
  rand int unsigned vectors_class;
  rand int unsigned tau_class;
  rand int unsigned gain_class;

  constraint shape_c {
    frames_class inside {[0 : 4]};
    pixels_class inside {[0 : 5]};
    vectors_class inside {[0 : 3]};
    tau_class inside {[0 : 3]};
    gain_class inside {[0 : 2]};
    frames_class == 0 -> frames == 8;
    frames_class == 1 -> frames inside {[9 : 15]};
    frames_class == 2 -> frames == 16;
    frames_class == 3 -> frames inside {[17 : 31]};
    frames_class == 4 -> frames == 32;
    pixels_class == 0 -> pixels == 64;
    pixels_class == 1 -> pixels inside {[65 : 255]};
    pixels_class inside {2, 3} -> pixels inside {[256 : 1024]};
    pixels_class == 4 -> pixels inside {[1025 : 2047]};
    pixels_class == 5 -> pixels == 2048;
    vectors_class == 0 -> vectors == 2;
    vectors_class == 1 -> vectors inside {[3 : 7]};
    vectors_class == 2 -> vectors == 8;
    tau_class == 0 -> tau < 256;
    tau_class == 1 -> tau inside {[256 : 4095]};
    tau_class == 2 -> tau inside {[4096 : 16383]};
    gain_class == 0 -> gain == 0;
    gain_class == 1 -> gain inside {[1 : 3]};
  }

  function cfi_ecf_cfg_t value();
    cfi_ecf_cfg_t cfg;
    cfg.frames = FramesW'(frames);
    cfg.pixels = PixelsW'(pixels);
    cfg.vectors = VectorsW'(vectors);
    cfg.iters = ItersW'(iters);
    cfg.rank_mode = adaptive ? RankAdaptive : RankFixed;
    cfg.rank = RankW'(rank);
    cfg.rank_min = RankW'(rank_min);
    cfg.rank_max = RankW'(rank_max);
    cfg.tau = TauW'(tau);
    cfg.start_mode = warm ? StartWarm : StartLoaded;
    cfg.start_page = page;
    cfg.gain = GainW'(gain);
    return cfg;
  endfunction

  static function cfi_ecf_cfg_t fixed(int frames, int pixels, int vectors = 4, int iters = 4, int rank = 2,
                                      bit page = 0);
    cfi_ecf_cfg_t cfg;
    cfg = CfgReset;
    cfg.frames = FramesW'(frames);
    cfg.pixels = PixelsW'(pixels);
    cfg.vectors = VectorsW'(vectors);
    cfg.iters = ItersW'(iters);
    cfg.rank = RankW'(rank);
    cfg.rank_min = '0;
    cfg.rank_max = RankW'(rank);
    cfg.start_page = page;
    return cfg;
  endfunction

  static function bit legal(cfi_ecf_cfg_t cfg);
    int n;
    int p;
    int k;
    n = int'(cfg.frames);
    p = int'(cfg.pixels);
    k = int'(cfg.vectors);
    return n >= FramesMin && n <= FramesMax && p >= PixelsMin && p <= PixelsMax && n * p <= BlockMax &&
        k >= VectorsMin && k <= VectorsMax && k + 2 <= n && cfg.iters >= ItersMin && cfg.iters <= ItersMax &&
        int'(cfg.rank) + 2 <= k && int'(cfg.rank_min) + 2 <= k && int'(cfg.rank_max) + 2 <= k &&
        cfg.rank_min <= cfg.rank_max;
  endfunction

  static function string text(cfi_ecf_cfg_t cfg);
    return $sformatf("N=%0d P=%0d K=%0d I=%0d %s k=%0d k_min=%0d k_max=%0d tau=%04h %s page=%0d gain=%0d",
                     cfg.frames, cfg.pixels, cfg.vectors, cfg.iters,
                     cfg.rank_mode == RankAdaptive ? "adaptive" : "fixed", cfg.rank, cfg.rank_min,
                     cfg.rank_max, cfg.tau, cfg.start_mode == StartWarm ? "warm" : "loaded", cfg.start_page,
                     cfg.gain);
  endfunction

  // register writes that program a set into the shadows
  static function void image(cfi_ecf_cfg_t cfg, ref int offsets[$], ref logic [31:0] data[$]);
    offsets = '{RegFrames, RegPixels, RegSubspace, RegRank, RegTau, RegStart, RegGain};
    data.delete();
    data.push_back(32'(cfg.frames));
    data.push_back(32'(cfg.pixels));
    data.push_back((32'(cfg.iters) << SubspaceItersLsb) | 32'(cfg.vectors));
    data.push_back((32'(cfg.rank_max) << RankMaxLsb) | (32'(cfg.rank_min) << RankMinLsb) |
                   (32'(cfg.rank_mode) << RankAdaptiveBit) | 32'(cfg.rank));
    data.push_back(32'(cfg.tau));
    data.push_back((32'(cfg.start_page) << StartPageBit) | 32'(cfg.start_mode));
    data.push_back(32'(cfg.gain));
  endfunction

endclass
