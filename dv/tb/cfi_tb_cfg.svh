class cfi_tb_cfg;

  rand int unsigned ensemble;
  rand int unsigned order;
  rand bit page;
  rand int unsigned gates;
  rand int unsigned beams;
  rand int unsigned groups;
  rand int unsigned kernel_axial;
  rand int unsigned kernel_lateral;
  rand int unsigned power_thresh;
  rand int unsigned var_thresh;
  rand int unsigned vel_limit;
  rand int unsigned tissue_power;
  rand int unsigned flash_power;
  rand int unsigned flash_count;
  rand int unsigned base_block;
  rand int unsigned base_offset;
  rand int unsigned pitch_extra;

  // test size knobs
  int unsigned max_samples = GroupMax;
  int unsigned max_groups = 3;
  int unsigned max_gates = GateMax;

  constraint legal_c {
    ensemble inside {[EnsMin : EnsMax]};
    order <= OrderMax;
    ensemble >= order + 2;
    gates inside {[GateMin : GateMax]};
    beams inside {[1 : BeamMax]};
    ensemble * gates * beams <= GroupMax;
    groups inside {[1 : SlotMax]};
    kernel_axial inside {[1 : AxialMax]};
    kernel_lateral inside {[1 : LateralMax]};
  }

  constraint size_c {
    ensemble * gates * beams <= max_samples;
    groups <= max_groups;
    gates <= max_gates;
  }

  constraint threshold_c {
    power_thresh < 1024;
    var_thresh < 256;
    vel_limit < 4096;
    tissue_power < 1024;
    flash_power < 1024;
    flash_count < 2048;
    power_thresh dist {0 := 2, [1 : 1023] := 6};
    var_thresh dist {255 := 2, [0 : 254] := 6};
    vel_limit dist {0 := 2, [1 : 2048] := 6, [2049 : 4095] := 1};
    tissue_power dist {1023 := 2, [0 : 1022] := 6};
    flash_count dist {0 := 3, [1 : 2047] := 4};
  }

  // base below 2^39 keeps every address of a frame inside the 40-bit bus
  constraint address_c {
    base_block < 32'h0800_0000;
    base_offset < 256;
    pitch_extra dist {0 := 4, [1 : 64] := 4, [65 : 4096] := 2};
  }

  function int unsigned line_pitch();
    return ((4 * gates + 15) / 16) * 16 + 16 * pitch_extra;
  endfunction

  function cfi_cfg_t value();
    cfi_cfg_t cfg;
    cfg.ensemble = EnsW'(ensemble);
    cfg.order = OrderW'(order);
    cfg.page = page;
    cfg.gates = GateW'(gates);
    cfg.beams = BeamW'(beams);
    cfg.groups = SlotW'(groups);
    cfg.kernel_axial = AxialW'(kernel_axial);
    cfg.kernel_lateral = LateralW'(kernel_lateral);
    cfg.power_thresh = PowerW'(power_thresh);
    cfg.var_thresh = VarW'(var_thresh);
    cfg.vel_limit = VelLimitW'(vel_limit);
    cfg.tissue_power = PowerW'(tissue_power);
    cfg.flash_power = PowerW'(flash_power);
    cfg.flash_count = GateW'(flash_count);
    cfg.grid_base = (64'(base_block) << 12) + 64'(base_offset) * 16;
    cfg.line_pitch = PitchW'(line_pitch());
    return cfg;
  endfunction

  // a fixed set with the reset thresholds
  static function cfi_cfg_t fixed(int ensemble, int order, int gates, int beams, int groups,
                                  int kernel_axial = 1, int kernel_lateral = 1, bit page = 0);
    cfi_cfg_t cfg;
    cfg = CfgReset;
    cfg.ensemble = EnsW'(ensemble);
    cfg.order = OrderW'(order);
    cfg.page = page;
    cfg.gates = GateW'(gates);
    cfg.beams = BeamW'(beams);
    cfg.groups = SlotW'(groups);
    cfg.kernel_axial = AxialW'(kernel_axial);
    cfg.kernel_lateral = LateralW'(kernel_lateral);
    cfg.grid_base = 64'h0010_0000;
    cfg.line_pitch = PitchW'(((4 * gates + 15) / 16) * 16);
    return cfg;
  endfunction

endclass
