typedef enum int {
  RelationAny,
  RelationUnder,
  RelationEqual,
  RelationOver
} cfi_das_tb_relation_e;

class cfi_das_tb_cfg;

  rand int unsigned quads;
  rand int unsigned samples;
  rand int unsigned lines;
  rand int unsigned depth;
  rand int unsigned rho;
  rand int unsigned alpha;
  rand int unsigned half_width;
  rand int unsigned shift;
  rand bit page;
  rand int unsigned mask_lo;
  rand int unsigned mask_hi;

  // size knobs of a test
  int unsigned max_beats = BeatsMax;
  int unsigned max_reads = 2 * LinesMax * DepthMax;
  int unsigned max_channels = ChannelsMax;
  int unsigned min_channels = ChannelsMin;
  cfi_das_tb_relation_e relation = RelationAny;

  rand int unsigned quads_class;
  rand int unsigned samples_class;
  rand int unsigned lines_class;
  rand int unsigned depth_class;
  rand int unsigned rho_class;
  rand int unsigned mask_class;
  rand int unsigned shift_class;
  rand int unsigned width_class;

  constraint legal_c {
    quads inside {[1 : 16]};
    samples inside {[SamplesMin : SamplesMax]};
    lines inside {[LinesMin : LinesMax]};
    depth inside {[DepthMin : DepthMax]};
    rho <= 32'h4000_0000;
    alpha < 32'h1_0000;
    half_width inside {[32'h1000 : 32'h7FF_FFFF]};
    shift < 16;
  }

  // every product has factors of bounded range, so nothing wraps in a 32-bit solver
  constraint size_c {
    4 * quads <= max_channels;
    4 * quads >= min_channels;
    quads * samples <= max_beats;
    lines * depth * (quads > 8 ? 2 : 1) <= max_reads;
    relation == RelationUnder -> lines * depth * (quads > 8 ? 2 : 1) < quads * samples;
    relation == RelationEqual -> lines * depth * (quads > 8 ? 2 : 1) == quads * samples;
    relation == RelationOver -> lines * depth * (quads > 8 ? 2 : 1) > quads * samples;
  }

  constraint shape_c {
    quads_class inside {[0 : 4]};
    samples_class inside {[0 : 3]};
    lines_class inside {[0 : 3]};
    depth_class inside {[0 : 3]};
    rho_class inside {[0 : 5]};
    mask_class inside {[0 : 5]};
    shift_class inside {[0 : 3]};
    width_class inside {[0 : 3]};
    width_class == 0 -> half_width == 32'h1000;
    width_class inside {[1 : 2]} -> half_width inside {[32'h1001 : 32'h8_0000]};
    quads_class == 0 -> quads == 1;
    quads_class == 1 -> quads inside {[2 : 8]};
    quads_class == 2 -> quads inside {[9 : 15]};
    quads_class == 3 -> quads == 16;
    samples_class == 0 -> samples == SamplesMin;
    samples_class == 1 -> samples inside {[65 : 255]};
    samples_class == 2 -> samples inside {[256 : 2047]};
    samples_class == 3 -> samples == SamplesMax;
    lines_class == 0 -> lines == 1;
    lines_class == 1 -> lines inside {[2 : 15]};
    lines_class == 2 -> lines == 16;
    depth_class == 0 -> depth == DepthMin;
    depth_class == 1 -> depth inside {[17 : 255]};
    depth_class == 2 -> depth inside {[256 : 2047]};
    rho_class == 0 -> rho == 0;
    rho_class == 1 -> rho inside {[1 : 32'h0400_0000]};
    rho_class == 2 -> rho == 32'h1000_0000;
    rho_class == 3 -> rho inside {[32'h0400_0001 : 32'h3FFF_FFFF]};
    rho_class == 4 -> rho == 32'h4000_0000;
    mask_class inside {[0 : 2]} -> mask_lo == 32'hFFFF_FFFF && mask_hi == 32'hFFFF_FFFF;
    shift_class inside {[0 : 1]} -> shift inside {[4 : 8]};
    shift_class == 2 -> shift < 4;
    shift_class == 3 -> shift inside {0, 15};
  }

  function cfi_das_cfg_t value();
    cfi_das_cfg_t cfg;
    cfg.channels = ChannelsW'(4 * quads);
    cfg.samples = SamplesW'(samples);
    cfg.lines = LinesW'(lines);
    cfg.depth = DepthW'(depth);
    cfg.rho = RhoW'(rho);
    cfg.alpha = AlphaW'(alpha);
    cfg.half_width_min = HalfWidthW'(half_width);
    cfg.shift = ShiftW'(shift);
    cfg.page = page;
    cfg.mask = {mask_hi, mask_lo};
    return cfg;
  endfunction

  static function cfi_das_cfg_t fixed(int channels, int samples, int lines, int depth, bit page = 0);
    cfi_das_cfg_t cfg;
    cfg = CfgReset;
    cfg.channels = ChannelsW'(channels);
    cfg.samples = SamplesW'(samples);
    cfg.lines = LinesW'(lines);
    cfg.depth = DepthW'(depth);
    cfg.page = page;
    cfg.shift = ShiftW'(channels >= 32 ? 5 : channels >= 8 ? 3 : 1);
    return cfg;
  endfunction

  static function int beats(cfi_das_cfg_t cfg);
    return int'(cfg.channels) * int'(cfg.samples) / 4;
  endfunction

  static function int passes(cfi_das_cfg_t cfg);
    return int'(cfg.channels) > 32 ? 2 : 1;
  endfunction

  static function int outputs(cfi_das_cfg_t cfg);
    return int'(cfg.lines) * int'(cfg.depth);
  endfunction

  static function int reads(cfi_das_cfg_t cfg);
    return outputs(cfg) * passes(cfg);
  endfunction

  // the rules of a legal set; every other field takes any value
  static function bit legal(cfi_das_cfg_t cfg);
    int channels;
    channels = int'(cfg.channels);
    return channels >= 4 && channels <= 64 && channels % 4 == 0 && cfg.samples >= SamplesMin &&
        cfg.samples <= SamplesMax && cfg.lines >= LinesMin && cfg.lines <= LinesMax && cfg.depth >= DepthMin &&
        cfg.depth <= DepthMax && cfg.rho <= RhoMax && cfg.half_width_min >= HalfWidthMin;
  endfunction

  static function string text(cfi_das_cfg_t cfg);
    return $sformatf("C=%0d N_in=%0d M=%0d N_out=%0d rho=%08h alpha=%04h h_min=%07h s=%0d page=%0d mask=%016h (W=%0d R=%0d)",
                     cfg.channels, cfg.samples, cfg.lines, cfg.depth, cfg.rho, cfg.alpha, cfg.half_width_min,
                     cfg.shift, cfg.page, cfg.mask, beats(cfg), reads(cfg));
  endfunction

  // the shadow writes that program a set
  static function void image(cfi_das_cfg_t cfg, ref int offsets[$], ref logic [31:0] data[$]);
    offsets = '{RegChannels, RegSamples, RegLines, RegDepth, RegRho, RegAlpha, RegHalfWidth, RegShift, RegPage,
                RegMaskLo, RegMaskHi};
    data.delete();
    data.push_back(32'(cfg.channels));
    data.push_back(32'(cfg.samples));
    data.push_back(32'(cfg.lines));
    data.push_back(32'(cfg.depth));
    data.push_back(32'(cfg.rho));
    data.push_back(32'(cfg.alpha));
    data.push_back(32'(cfg.half_width_min));
    data.push_back(32'(cfg.shift));
    data.push_back(32'(cfg.page));
    data.push_back(cfg.mask[31:0]);
    data.push_back(cfg.mask[63:32]);
  endfunction

endclass
