class cfi_model_regs;

  logic [31:0] shadow[int];

  function new();
    reset();
  endfunction

  function void reset();
    shadow.delete();
    shadow[RegEnsemble] = 32'd8;
    shadow[RegFilter] = 32'h0000_0001;
    shadow[RegGates] = 32'd256;
    shadow[RegBeams] = 32'd4;
    shadow[RegGroups] = 32'd1;
    shadow[RegKernel] = 32'h0000_0101;
    shadow[RegPowerThresh] = 32'd0;
    shadow[RegVarThresh] = 32'd255;
    shadow[RegReject] = 32'h03FF_0000;
    shadow[RegFlash] = 32'h0000_03FF;
    shadow[RegGridBaseLo] = 32'd0;
    shadow[RegGridBaseHi] = 32'd0;
    shadow[RegLinePitch] = 32'd1024;
  endfunction

  static function logic [31:0] field_mask(int offset);
    case (offset)
      RegEnsemble: return 32'h0000_003F;
      RegFilter: return 32'h0000_0107;
      RegGates: return 32'h0000_07FF;
      RegBeams: return 32'h0000_001F;
      RegGroups: return 32'h0000_00FF;
      RegKernel: return 32'h0000_030F;
      RegPowerThresh: return 32'h0000_03FF;
      RegVarThresh: return 32'h0000_00FF;
      RegReject: return 32'h03FF_0FFF;
      RegFlash: return 32'h07FF_03FF;
      RegGridBaseLo: return 32'hFFFF_FFF0;
      RegGridBaseHi: return 32'hFFFF_FFFF;
      RegLinePitch: return 32'h00FF_FFF0;
      default: return 32'h0;
    endcase
  endfunction

  static function bit is_shadow(int offset);
    return offset >= RegEnsemble && offset <= RegLinePitch && offset % 4 == 0;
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

  // the register fields as the active set holds them
  function cfi_cfg_t cfg();
    cfi_cfg_t value;
    value.ensemble = shadow[RegEnsemble][5:0];
    value.order = shadow[RegFilter][2:0];
    value.page = shadow[RegFilter][8];
    value.gates = shadow[RegGates][10:0];
    value.beams = shadow[RegBeams][4:0];
    value.groups = shadow[RegGroups][7:0];
    value.kernel_axial = shadow[RegKernel][3:0];
    value.kernel_lateral = shadow[RegKernel][9:8];
    value.power_thresh = shadow[RegPowerThresh][9:0];
    value.var_thresh = shadow[RegVarThresh][7:0];
    value.vel_limit = shadow[RegReject][11:0];
    value.tissue_power = shadow[RegReject][25:16];
    value.flash_power = shadow[RegFlash][9:0];
    value.flash_count = shadow[RegFlash][26:16];
    value.grid_base = {shadow[RegGridBaseHi], shadow[RegGridBaseLo]};
    value.line_pitch = shadow[RegLinePitch][23:0];
    return value;
  endfunction

  // register image of a configuration, in write order
  static function void image(cfi_cfg_t value, ref int offsets[$], ref logic [31:0] data[$]);
    offsets = '{RegEnsemble, RegFilter, RegGates, RegBeams, RegGroups, RegKernel, RegPowerThresh,
                RegVarThresh, RegReject, RegFlash, RegGridBaseLo, RegGridBaseHi, RegLinePitch};
    data = '{32'(value.ensemble),
             32'(value.order) | (32'(value.page) << 8),
             32'(value.gates),
             32'(value.beams),
             32'(value.groups),
             32'(value.kernel_axial) | (32'(value.kernel_lateral) << 8),
             32'(value.power_thresh),
             32'(value.var_thresh),
             32'(value.vel_limit) | (32'(value.tissue_power) << 16),
             32'(value.flash_power) | (32'(value.flash_count) << 16),
             value.grid_base[31:0] & 32'hFFFF_FFF0,
             value.grid_base[63:32],
             32'(value.line_pitch) & 32'h00FF_FFF0};
  endfunction

endclass
