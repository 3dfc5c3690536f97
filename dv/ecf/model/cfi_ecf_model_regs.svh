class cfi_ecf_model_regs;

  logic [31:0] shadow[int];

  function new();
    reset();
  endfunction

  static function logic [31:0] image_of(cfi_ecf_cfg_t cfg, int offset);
    case (offset)
      RegFrames: return 32'(cfg.frames);
      RegPixels: return 32'(cfg.pixels);
      RegSubspace: return 32'(cfg.vectors) | (32'(cfg.iters) << SubspaceItersLsb);
      RegRank:
      return 32'(cfg.rank) | (32'(cfg.rank_mode) << RankAdaptiveBit) |
          (32'(cfg.rank_min) << RankMinLsb) | (32'(cfg.rank_max) << RankMaxLsb);
      RegTau: return 32'(cfg.tau);
      RegStart: return 32'(cfg.start_mode) << StartWarmBit | (32'(cfg.start_page) << StartPageBit);
      RegGain: return 32'(cfg.gain);
      default: return '0;
    endcase
  endfunction

  // register image of a configuration, in write order
  static function void image(cfi_ecf_cfg_t cfg, ref int offsets[$], ref logic [31:0] data[$]);
    offsets = '{RegFrames, RegPixels, RegSubspace, RegRank, RegTau, RegStart, RegGain};
    data.delete();
    foreach (offsets[i]) data.push_back(image_of(cfg, offsets[i]));
  endfunction

  function void reset();
    int offsets[$];
    logic [31:0] data[$];
    shadow.delete();
    image(CfgReset, offsets, data);
    foreach (offsets[i]) shadow[offsets[i]] = data[i];
  endfunction

  static function logic [31:0] field_mask(int offset);
    case (offset)
      RegFrames: return 32'h0000_003F;
      RegPixels: return 32'h0000_0FFF;
      RegSubspace: return 32'h0000_1F0F;
      RegRank: return 32'h0F0F_010F;
      RegTau: return 32'h0000_FFFF;
      RegStart: return 32'h0000_0101;
      RegGain: return 32'h0000_000F;
      default: return 32'h0;
    endcase
  endfunction

  static function bit is_shadow(int offset);
    return offset >= int'(RegFrames) && offset <= int'(RegGain) && offset % 4 == 0;
  endfunction

  static function logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function void write(int offset, logic [31:0] data, logic [3:0] strb);
    logic [31:0] lanes;
    lanes = strobe_mask(strb);
    shadow[offset] = ((shadow[offset] & ~lanes) | (data & lanes)) & field_mask(offset);
  endfunction

  function logic [31:0] read(int offset);
    return shadow[offset];
  endfunction

  // the shadow set as a configuration
  function cfi_ecf_cfg_t cfg();
    cfi_ecf_cfg_t value;
    value.frames = shadow[RegFrames][FramesW-1:0];
    value.pixels = shadow[RegPixels][PixelsW-1:0];
    value.vectors = shadow[RegSubspace][VectorsW-1:0];
    value.iters = shadow[RegSubspace][SubspaceItersLsb+:ItersW];
    value.rank_mode = cfi_ecf_rank_mode_e'(shadow[RegRank][RankAdaptiveBit]);
    value.rank = shadow[RegRank][RankW-1:0];
    value.rank_min = shadow[RegRank][RankMinLsb+:RankW];
    value.rank_max = shadow[RegRank][RankMaxLsb+:RankW];
    value.tau = shadow[RegTau][TauW-1:0];
    value.start_mode = cfi_ecf_start_mode_e'(shadow[RegStart][StartWarmBit]);
    value.start_page = shadow[RegStart][StartPageBit];
    value.gain = shadow[RegGain][GainW-1:0];
    return value;
  endfunction

endclass
