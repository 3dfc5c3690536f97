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

  constraint legal_c {
    frames inside {[FramesMin : FramesMax]};
    pixels inside {[PixelsMin : PixelsMax]};
    frames * pixels <= BlockMax;
    vectors inside {[VectorsMin : VectorsMax]};
    vectors + 2 <= frames;
    iters inside {[ItersMin : ItersMax]};
    rank + 2 <= vectors;
    rank_min + 2 <= vectors;
    rank_max + 2 <= vectors;
    rank_min <= rank_max;
    tau < 65536;
    gain < 16;
  }

  constraint size_c {
    frames * pixels <= max_samples;
    frames * pixels >= min_samples;
    iters <= max_iters;
  }

  constraint shape_c {
    frames dist {8 := 2, [9 : 15] := 2, 16 := 2, [17 : 31] := 2, 32 := 2};
    pixels dist {64 := 2, [65 : 255] := 3, [256 : 1024] := 3, [1025 : 2047] := 1, 2048 := 1};
    vectors dist {2 := 1, [3 : 7] := 3, 8 := 2};
    tau dist {0 := 1, [1 : 255] := 2, [256 : 4095] := 4, [4096 : 65535] := 1};
    gain dist {0 := 3, [1 : 3] := 3, [4 : 15] := 1};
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
