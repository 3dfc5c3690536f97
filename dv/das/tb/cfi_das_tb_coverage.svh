typedef enum int {
  EventComplete,
  EventCutShort,
  EventFirstLine,
  EventEnableDrop,
  EventStray,
  EventCommitIdle,
  EventCommitFiring,
  EventCommitRefused,
  EventPageRefused,
  EventSaturated,
  EventStopped
} cfi_das_tb_event_e;

typedef enum int {
  RaceShadowAtCommit,
  RaceCommitAtStart,
  RaceCommitBehindCommit,
  RaceEnableAndCommit,
  RaceDisableAtStart,
  RaceDisableAtLast,
  RaceCounterClear,
  RacePageAtCapture,
  RacePageAtLastOutput,
  RacePageAtDrop,
  RaceStatusClear,
  RaceShadowMakesIllegal,
  RaceLineDuringFetch,
  RaceStartAfterShadowWrite
} cfi_das_tb_race_e;

class cfi_das_tb_coverage;

  // configuration of each firing sent
  int channels;
  int passes;
  int samples;
  int lines;
  int depth;
  int relation;
  int rho_class;
  int shift;
  int page;
  bit mask_full;
  int geometry;
  int window;

  int kind;
  int race;
  int in_gap;
  int out_stall;
  bit rail;
  bit zero;
  int access;
  int reset_kind;
  int edge_offset;
  bit edge_power;

  covergroup cfg_cg;
    cp_channels: coverpoint channels {
      bins fewest = {4};
      bins one_pass = {[8 : 32]};
      bins two_pass = {[36 : 60]};
      bins most = {64};
    }
    cp_passes: coverpoint passes {bins passes[] = {1, 2};}
    cp_samples: coverpoint samples {
      bins fewest = {64};
      bins middle = {[65 : 2047]};
      bins most = {2048};
    }
    cp_lines: coverpoint lines {
      bins one = {1};
      bins some = {[2 : 15]};
      bins most = {16};
    }
    cp_depth: coverpoint depth {
      bins fewest = {16};
      bins middle = {[17 : 1023]};
      bins long_line = {[1024 : 2048]};
    }
    cp_relation: coverpoint relation {
      bins read_shorter = {0};
      bins equal = {1};
      bins read_longer = {2};
    }
    cp_rho: coverpoint rho_class {
      bins zero = {0};
      bins low = {1};
      bins one = {2};
      bins high = {3};
      bins four = {4};
    }
    cp_shift: coverpoint shift {
      bins none = {0};
      bins some = {[1 : 14]};
      bins most = {15};
    }
    cp_page: coverpoint page {bins pages[] = {0, 1};}
    cp_mask: coverpoint mask_full {bins partial = {0}; bins full = {1};}
    cp_geometry: coverpoint geometry {
      bins linear = {GeometryLinear};
      bins steered = {GeometrySteered};
      bins phased = {GeometryPhased};
      bins convex = {GeometryConvex};
      bins random = {GeometryRandom};
    }
    cp_window: coverpoint window {bins kinds[] = {[WindowRect : WindowRandom]};}
    x_passes_relation: cross cp_passes, cp_relation;
    x_passes_page: cross cp_passes, cp_page;
  endgroup

  covergroup event_cg;
    cp_kind: coverpoint kind {
      bins complete = {EventComplete};
      bins cut_short = {EventCutShort};
      bins first_line = {EventFirstLine};
      bins enable_drop = {EventEnableDrop};
      bins stray = {EventStray};
      bins commit_idle = {EventCommitIdle};
      bins commit_firing = {EventCommitFiring};
      bins commit_refused = {EventCommitRefused};
      bins page_refused = {EventPageRefused};
      bins saturated = {EventSaturated};
      bins stopped = {EventStopped};
    }
  endgroup

  covergroup race_cg;
    cp_race: coverpoint race {
      bins shadow_at_commit = {RaceShadowAtCommit};
      bins commit_at_start = {RaceCommitAtStart};
      bins commit_behind_commit = {RaceCommitBehindCommit};
      bins enable_and_commit = {RaceEnableAndCommit};
      bins disable_at_start = {RaceDisableAtStart};
      bins disable_at_last = {RaceDisableAtLast};
      bins counter_clear = {RaceCounterClear};
      bins page_at_capture = {RacePageAtCapture};
      bins page_at_last_output = {RacePageAtLastOutput};
      bins page_at_drop = {RacePageAtDrop};
      bins status_clear = {RaceStatusClear};
      bins shadow_makes_illegal = {RaceShadowMakesIllegal};
      bins line_during_fetch = {RaceLineDuringFetch};
      bins start_after_shadow_write = {RaceStartAfterShadowWrite};
    }
  endgroup

  covergroup flow_cg;
    cp_in_gap: coverpoint in_gap {
      bins none = {0};
      bins short_gap = {[1 : 3]};
      bins long_gap = {[4 : $]};
    }
    cp_out_stall: coverpoint out_stall {
      bins none = {0};
      bins short_stall = {[1 : 3]};
      bins medium_stall = {[4 : 63]};
      bins long_stall = {[64 : $]};
    }
  endgroup

  covergroup output_cg;
    cp_rail: coverpoint rail;
    cp_zero: coverpoint zero;
  endgroup

  covergroup register_cg;
    cp_access: coverpoint access {
      bins control_read = {0};
      bins control_write = {2};
      bins control_refused = {3};
      bins shadow_read = {4};
      bins shadow_write = {6};
      bins counter_read = {8};
      bins counter_clear = {10};
      bins position_read = {12};
      bins position_write = {14};
      bins position_refused = {15};
      bins window_read = {16};
      bins window_write = {18};
      bins window_refused = {19};
      bins line_read = {20};
      bins line_write = {22};
      bins line_refused = {23};
      bins unmapped_read = {25};
      bins unmapped_write = {27};
    }
  endgroup

  // aperture offset D against the half-width H, for channels within one LSB of the edge
  covergroup edge_cg;
    cp_offset: coverpoint edge_offset {
      bins one_inside = {-1};
      bins tie = {0};
      bins one_outside = {1};
    }
    cp_power: coverpoint edge_power {bins other = {0}; bins power_of_two = {1};}
    x_offset_power: cross cp_offset, cp_power;
  endgroup

  covergroup reset_cg;
    cp_reset: coverpoint reset_kind {
      bins idle = {0};
      bins firing_open = {1};
      bins output_busy = {2};
      bins first_cycle_access = {3};
      bins held_access = {4};
    }
  endgroup

  function new();
    cfg_cg = new();
    event_cg = new();
    race_cg = new();
    flow_cg = new();
    output_cg = new();
    register_cg = new();
    reset_cg = new();
    edge_cg = new();
  endfunction

  function void sample_cfg(cfi_das_cfg_t cfg, int geometry_kind, int window_kind);
    int reads;
    int beats;
    channels = int'(cfg.channels);
    passes = cfi_das_tb_cfg::passes(cfg);
    samples = int'(cfg.samples);
    lines = int'(cfg.lines);
    depth = int'(cfg.depth);
    reads = cfi_das_tb_cfg::reads(cfg);
    beats = cfi_das_tb_cfg::beats(cfg);
    relation = reads < beats ? 0 : reads == beats ? 1 : 2;
    rho_class = cfg.rho == 0 ? 0 : cfg.rho < 31'h0400_0000 ? 1 : cfg.rho == 31'h1000_0000 ? 2 :
        cfg.rho < RhoMax ? 3 : 4;
    shift = int'(cfg.shift);
    page = int'(cfg.page);
    mask_full = &cfg.mask;
    geometry = geometry_kind;
    window = window_kind;
    cfg_cg.sample();
  endfunction

  function void sample_event(cfi_das_tb_event_e which);
    kind = int'(which);
    event_cg.sample();
  endfunction

  function void sample_race(cfi_das_tb_race_e which);
    race = int'(which);
    race_cg.sample();
  endfunction

  function void sample_flow(int gap, int stall);
    in_gap = gap;
    out_stall = stall;
    flow_cg.sample();
  endfunction

  function void sample_out(logic [31:0] tdata, bit saturated);
    rail = saturated;
    zero = tdata == '0;
    output_cg.sample();
  endfunction

  function void sample_access(int addr, bit is_write, bit error);
    int region;
    if (addr >= int'(RegLineBase)) region = 5;
    else if (addr >= int'(RegWindowBase) && addr < int'(RegWindowBase) + 2 * int'(RegWindowPageStride)) region = 4;
    else if (addr >= int'(RegPositionBase) && addr < int'(RegWindowBase)) region = 3;
    else if (addr >= int'(RegFiringsDone) && addr <= int'(RegSaturated)) region = 2;
    else if (addr >= int'(RegChannels) && addr <= int'(RegMaskHi)) region = 1;
    else if (addr <= int'(RegIrqEnable) || addr == int'(RegLinePage)) region = 0;
    else region = 6;
    access = 4 * region + 2 * int'(is_write) + int'(error);
    register_cg.sample();
  endfunction

  function void sample_reset(int which);
    reset_kind = which;
    reset_cg.sample();
  endfunction

  // Every enabled channel of a firing that lies within one LSB of its aperture edge while its read position is
  // inside the record, from the page as loaded; returns the number of ties (D = H).
  function int sample_edges(cfi_das_cfg_t cfg, cfi_das_tb_page page, int first);
    int ties;
    ties = 0;
    for (int m = 0; m < int'(cfg.lines); m++) begin
      logic [31:0] fields[LineFields];
      int entry;
      entry = (first + m) % LineEntries;
      foreach (fields[f]) fields[f] = page.words.exists(entry * 16 + f) ? page.words[entry*16+f] : '0;
      for (int k = 0; k < int'(cfg.depth); k++) begin
        longint a;
        longint h;
        longint gm;
        int lead;
        a = cfi_das_model_arith::step(fields[FieldA0], fields[FieldAs], k);
        cfi_das_model_arith::recip(cfi_das_model_arith::step(fields[FieldR0], fields[FieldRs], k),
                                   longint'(cfg.alpha), longint'(cfg.half_width_min), h, gm, lead);
        for (int c = 0; c < int'(cfg.channels); c++) begin
          longint distance;
          longint tau;
          if (!cfg.mask[c]) continue;
          distance = cfi_das_model_arith::coord(32'(page.s[c])) - a;
          if (distance < 0) distance = -distance;
          if (distance < h - 1 || distance > h + 1) continue;
          tau = cfi_das_model_arith::read_position(cfi_das_model_arith::step(fields[FieldX0], fields[FieldSx], k),
                                                   cfi_das_model_arith::step(fields[FieldZ0], fields[FieldSz], k),
                                                   cfi_das_model_arith::step(fields[FieldT0], fields[FieldTs], k),
                                                   cfi_das_model_arith::coord(32'(page.x[c])),
                                                   cfi_das_model_arith::coord(32'(page.z[c])));
          if (tau < 0 || (tau >>> 16) > longint'(cfg.samples) - 2) continue;
          edge_offset = int'(distance - h);
          edge_power = (h & (h - 1)) == 0;
          edge_cg.sample();
          if (distance == h) ties++;
        end
      end
    end
    return ties;
  endfunction

  function void report();
    $display("coverage: configuration %0.1f%%, events %0.1f%%, races %0.1f%%, flow %0.1f%%, output %0.1f%%, registers %0.1f%%, resets %0.1f%%, aperture edge %0.1f%%",
             cfg_cg.get_coverage(), event_cg.get_coverage(), race_cg.get_coverage(), flow_cg.get_coverage(),
             output_cg.get_coverage(), register_cg.get_coverage(), reset_cg.get_coverage(), edge_cg.get_coverage());
  endfunction

endclass
