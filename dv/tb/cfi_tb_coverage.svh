class cfi_tb_coverage;

  // configuration of each frame
  int ensemble;
  int order;
  int gates;
  int beams;
  int groups;
  int kernel_axial;
  int kernel_lateral;
  int page;

  // framing
  int kind;
  int place;
  int slot_place;
  bit zero_gap;

  // records
  bit flow;
  bit flash;
  int phase_class;
  int power_class;
  int variance_class;

  // write port
  int burst_beats;
  bit burst_to_boundary;
  bit partial_strobe;
  int response;
  int outstanding;

  // register port
  int region;
  bit slverr;
  bit write;

  covergroup cfg_cg;
    cp_ensemble: coverpoint ensemble {
      bins shortest = {4};
      bins short_range = {[5 : 8]};
      bins middle = {[9 : 16]};
      bins long_range = {[17 : 31]};
      bins longest = {32};
    }
    cp_order: coverpoint order {bins orders[] = {[0 : 4]};}
    cp_tight: coverpoint (ensemble == order + 2) {bins tight = {1};}
    cp_gates: coverpoint gates {
      bins fewest = {16};
      bins odd_tail = {[17 : 19]};
      bins small_range = {[20 : 255]};
      bins large_range = {[256 : 1023]};
      bins most = {1024};
    }
    cp_beams: coverpoint beams {
      bins one = {1};
      bins few = {[2 : 8]};
      bins many = {[9 : 15]};
      bins most = {16};
    }
    cp_groups: coverpoint groups {
      bins one = {1};
      bins few = {[2 : 3]};
      bins many = {[4 : 255]};
    }
    cp_axial: coverpoint kernel_axial {
      bins one = {1};
      bins even = {2, 4, 6, 8, 10, 12, 14};
      bins odd = {3, 5, 7, 9, 11, 13};
      bins widest = {15};
    }
    cp_lateral: coverpoint kernel_lateral {bins kernels[] = {[1 : 3]};}
    cp_page: coverpoint page {bins pages[] = {0, 1};}
    x_order_ensemble: cross cp_order, cp_ensemble;
  endgroup

  covergroup framing_cg;
    cp_kind: coverpoint kind {
      bins accepted = {EventAccepted};
      bins early = {EventEarlyFiring};
      bins missing = {EventMissingFiring};
      bins cut_short = {EventCutShort};
      bins discarded = {EventDiscarded};
      bins abort_partial = {EventAbortPartial};
      bins abort_between = {EventAbortBetween};
      bins commit_idle = {EventCommitIdle};
      bins commit_boundary = {EventCommitBoundary};
      bins commit_refused = {EventCommitRefused};
    }
    cp_place: coverpoint place {
      bins first_beats = {0};
      bins middle = {1};
      bins last_beat = {2};
    }
    cp_slot: coverpoint slot_place {
      bins first_slot = {0};
      bins middle_slot = {1};
      bins last_slot = {2};
    }
    cp_zero_gap: coverpoint zero_gap;
    // a missing firing start can only fall on a firing boundary, never on the first or last beats
    x_fault_place: cross cp_kind, cp_place {
      ignore_bins others = !binsof(cp_kind) intersect {EventEarlyFiring, EventMissingFiring, EventCutShort};
      ignore_bins missing_ends = binsof(cp_kind) intersect {EventMissingFiring} &&
          binsof(cp_place) intersect {0, 2};
    }
    x_fault_slot: cross cp_kind, cp_slot {
      ignore_bins others = !binsof(cp_kind) intersect {EventEarlyFiring, EventMissingFiring, EventCutShort};
    }
    x_commit_gap: cross cp_kind, cp_zero_gap {
      ignore_bins others = !binsof(cp_kind) intersect {EventCommitBoundary};
    }
  endgroup

  covergroup record_cg;
    cp_flow: coverpoint flow;
    cp_flash: coverpoint flash;
    cp_phase: coverpoint phase_class {
      bins negative_axis = {0};
      bins zero = {1};
      bins other = {2};
    }
    cp_power: coverpoint power_class {
      bins zero = {0};
      bins other = {1};
      bins top = {2};
    }
    cp_variance: coverpoint variance_class {
      bins zero = {0};
      bins other = {1};
      bins top = {2};
    }
  endgroup

  covergroup write_cg;
    cp_beats: coverpoint burst_beats {
      bins single = {1};
      bins middle = {[2 : 15]};
      bins full = {16};
    }
    cp_boundary: coverpoint burst_to_boundary;
    cp_strobe: coverpoint partial_strobe;
    cp_response: coverpoint response {bins responses[] = {[0 : 3]};}
    cp_outstanding: coverpoint outstanding {
      bins one = {1};
      bins some = {[2 : 7]};
      bins limit = {8};
    }
  endgroup

  covergroup register_cg;
    cp_region: coverpoint region {
      bins control = {0};
      bins shadow = {1};
      bins counter = {2};
      bins coefficient = {3};
      bins unmapped = {4};
    }
    cp_write: coverpoint write;
    cp_slverr: coverpoint slverr;
    x_access: cross cp_region, cp_write, cp_slverr;
  endgroup

  function new();
    cfg_cg = new();
    framing_cg = new();
    record_cg = new();
    write_cg = new();
    register_cg = new();
  endfunction

  function void sample_cfg(cfi_cfg_t cfg);
    ensemble = int'(cfg.ensemble);
    order = int'(cfg.order);
    gates = int'(cfg.gates);
    beams = int'(cfg.beams);
    groups = int'(cfg.groups);
    kernel_axial = int'(cfg.kernel_axial);
    kernel_lateral = int'(cfg.kernel_lateral);
    page = int'(cfg.page);
    cfg_cg.sample();
  endfunction

  function void sample_event(cfi_model_event_t event_value);
    kind = int'(event_value.kind);
    place = event_value.position <= 2 ? 0 : event_value.position >= event_value.size - 1 ? 2 : 1;
    slot_place = event_value.slot == 0 ? 0 : event_value.slot == event_value.groups - 1 ? 2 : 1;
    zero_gap = event_value.zero_gap;
    framing_cg.sample();
  endfunction

  function void sample_record(logic [31:0] record);
    int phase;
    int power;
    int variance;
    phase = int'($signed(record[11:0]));
    power = int'(record[21:12]);
    variance = int'(record[29:22]);
    flow = record[30];
    flash = record[31];
    phase_class = phase == -2048 ? 0 : phase == 0 ? 1 : 2;
    power_class = power == 0 ? 0 : power == 1023 ? 2 : 1;
    variance_class = variance == 0 ? 0 : variance == 255 ? 2 : 1;
    record_cg.sample();
  endfunction

  function void sample_burst(longint unsigned addr, int len, int outstanding_now);
    burst_beats = len + 1;
    burst_to_boundary = (addr + 16 * (len + 1)) % 4096 == 0;
    partial_strobe = 0;
    response = 0;
    outstanding = outstanding_now;
    write_cg.sample();
  endfunction

  function void sample_beat(logic [15:0] strb);
    partial_strobe = strb != 16'hFFFF;
    write_cg.sample();
  endfunction

  function void sample_response(logic [1:0] resp);
    response = int'(resp);
    write_cg.sample();
  endfunction

  function void sample_access(int addr, bit is_write, bit error);
    int offset;
    offset = addr & ~3;
    if (offset == RegControl || offset == RegStatus || offset == RegIrqStatus || offset == RegIrqEnable ||
        offset == RegId)
      region = 0;
    else if (cfi_model_regs::is_shadow(offset)) region = 1;
    else if (cfi_system_model::is_counter(offset)) region = 2;
    else if (offset >= RegCoefBase && offset % RegCoefPageStride < BasisMax * RegCoefVectorStride) region = 3;
    else region = 4;
    write = is_write;
    slverr = error;
    register_cg.sample();
  endfunction

  function void report();
    $display("coverage: configuration %0.1f%%, framing %0.1f%%, records %0.1f%%, writes %0.1f%%, registers %0.1f%%",
             cfg_cg.get_coverage(), framing_cg.get_coverage(), record_cg.get_coverage(), write_cg.get_coverage(),
             register_cg.get_coverage());
  endfunction

endclass
