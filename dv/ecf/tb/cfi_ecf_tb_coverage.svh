class cfi_ecf_tb_coverage;

  // configuration of each opened block
  int frames;
  int pixels;
  int samples;
  int vectors;
  int iters;
  int rank_mode;
  int rank;
  int start_mode;
  int page;
  int gain;

  // input events
  int kind;
  int fault_place;

  // requests meeting on one edge, as the testbench arranged them
  int race;

  // flow control
  int in_gap;
  int out_stall;

  // output
  int rank_out;
  bit rail;

  // register port
  int access;

  // resets
  int reset_kind;

  covergroup cfg_cg;
    cp_frames: coverpoint frames {
      bins fewest = {8};
      bins short_range = {[9 : 15]};
      bins sixteen = {16};
      bins long_range = {[17 : 31]};
      bins most = {32};
    }
    cp_pixels: coverpoint pixels {
      bins fewest = {64};
      bins small_range = {[65 : 255]};
      bins middle = {[256 : 1024]};
      bins large_range = {[1025 : 2047]};
      bins most = {2048};
    }
    cp_samples: coverpoint samples {
      bins small_block = {[512 : 2047]};
      bins middle = {[2048 : 16383]};
      bins largest = {16384};
    }
    cp_vectors: coverpoint vectors {bins counts[] = {[2 : 8]};}
    cp_tight: coverpoint (vectors + 2 == frames) {bins tight = {1};}
    cp_iters: coverpoint iters {
      bins one = {1};
      bins few = {[2 : 7]};
      bins eight = {8};
      bins many = {[9 : 15]};
      bins most = {16};
    }
    cp_rank_mode: coverpoint rank_mode {bins modes[] = {0, 1};}
    cp_rank: coverpoint rank {bins ranks[] = {[0 : 6]};}
    cp_start: coverpoint start_mode {bins modes[] = {0, 1};}
    cp_page: coverpoint page {bins pages[] = {0, 1};}
    cp_gain: coverpoint gain {
      bins none = {0};
      bins some = {[1 : 14]};
      bins most = {15};
    }
    x_samples_iters: cross cp_samples, cp_iters;
    x_mode_start: cross cp_rank_mode, cp_start;
  endgroup

  covergroup input_cg;
    cp_kind: coverpoint kind {
      bins complete = {EcfEventBlockComplete};
      bins cut_short = {EcfEventCutShort};
      bins early_frame = {EcfEventEarlyFrame};
      bins missing_frame = {EcfEventMissingFrame};
      bins stray = {EcfEventStray};
      bins enable_drop = {EcfEventEnableDrop};
      bins commit_idle = {EcfEventCommitIdle};
      bins commit_block = {EcfEventCommitBlock};
      bins commit_refused = {EcfEventCommitRefused};
      bins basis_refused = {EcfEventBasisRefused};
      bins warm_start = {EcfEventWarmStart};
      bins saturated = {EcfEventSaturated};
    }
    cp_fault_place: coverpoint fault_place {
      bins cut_first = {0};
      bins cut_middle = {1};
      bins cut_last = {2};
      bins early_first = {3};
      bins early_middle = {4};
      bins early_last = {5};
      bins missing_middle = {7};
      bins missing_last = {8};
      bins drop_first = {9};
      bins drop_middle = {10};
      bins drop_last = {11};
    }
  endgroup

  covergroup race_cg;
    cp_race: coverpoint race {
      bins shadow_write_at_commit = {0};
      bins commit_at_block_start = {1};
      bins commit_behind_commit = {2};
      bins enable_and_commit = {3};
      bins clear_enable_at_block_start = {4};
      bins clear_enable_at_last_beat = {5};
      bins counter_clear_under_events = {6};
      bins basis_write_at_capture = {7};
      bins commit_while_disabling = {9};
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
    cp_rank: coverpoint rank_out {bins ranks[] = {[0 : 6]};}
    cp_rail: coverpoint rail;
  endgroup

  covergroup register_cg;
    cp_access: coverpoint access {
      bins control_read = {0};
      bins control_write = {2};
      bins shadow_read = {4};
      bins shadow_write = {6};
      bins block_status_read = {8};
      bins block_status_write = {10};
      bins counter_read = {12};
      bins counter_clear = {14};
      bins start_read = {16};
      bins start_write = {18};
      bins start_refused = {19};
      bins unmapped_read = {21};
      bins unmapped_write = {23};
    }
  endgroup

  covergroup reset_cg;
    cp_reset: coverpoint reset_kind {
      bins idle = {0};
      bins block_open = {1};
      bins output_busy = {2};
      bins first_cycle_access = {3};
      bins held_access = {4};
      bins warm_mid_traffic = {5};
    }
  endgroup

  function new();
    cfg_cg = new();
    input_cg = new();
    race_cg = new();
    flow_cg = new();
    output_cg = new();
    register_cg = new();
    reset_cg = new();
  endfunction

  function void sample_cfg(cfi_ecf_cfg_t cfg);
    frames = int'(cfg.frames);
    pixels = int'(cfg.pixels);
    samples = frames * pixels;
    vectors = int'(cfg.vectors);
    iters = int'(cfg.iters);
    rank_mode = int'(cfg.rank_mode);
    rank = int'(cfg.rank_mode == RankAdaptive ? cfg.rank_max : cfg.rank);
    start_mode = int'(cfg.start_mode);
    page = int'(cfg.start_page);
    gain = int'(cfg.gain);
    cfg_cg.sample();
  endfunction

  // position is the beat of the block at the event, frames and pixels its shape
  function void sample_event(cfi_ecf_event_e event_kind, int position, int block_frames, int block_pixels);
    int frame;
    int place;
    kind = int'(event_kind);
    frame = block_pixels > 0 ? position / block_pixels : 0;
    place = frame == 0 ? 0 : frame >= block_frames - 1 ? 2 : 1;
    case (event_kind)
      EcfEventCutShort: fault_place = place;
      EcfEventEarlyFrame: fault_place = 3 + place;
      EcfEventMissingFrame: fault_place = 6 + place;
      EcfEventEnableDrop: fault_place = 9 + place;
      default: fault_place = -1;
    endcase
    input_cg.sample();
  endfunction

  function void sample_race(int which);
    race = which;
    race_cg.sample();
  endfunction

  function void sample_flow(int gap, int stall);
    in_gap = gap;
    out_stall = stall;
    flow_cg.sample();
  endfunction

  function void sample_out(logic [31:0] tdata, int rank_value);
    rank_out = rank_value;
    rail = tdata[15:0] inside {16'h7FFF, 16'h8000} || tdata[31:16] inside {16'h7FFF, 16'h8000};
    output_cg.sample();
  endfunction

  function void sample_access(int addr, bit is_write, bit error);
    int offset;
    int region;
    offset = addr & 12'hFFC;
    if (offset <= int'(RegIrqEnable)) region = 0;
    else if (cfi_ecf_model_regs::is_shadow(offset)) region = 1;
    else if (offset == int'(RegLastBlock) || cfi_ecf_model::is_ritz(offset)) region = 2;
    else if (cfi_ecf_model::is_counter(offset)) region = 3;
    else if (offset >= int'(RegStartBase)) region = 4;
    else region = 5;
    access = 4 * region + 2 * int'(is_write) + int'(error);
    register_cg.sample();
  endfunction

  function void sample_reset(int which);
    reset_kind = which;
    reset_cg.sample();
  endfunction

  function void report();
    $display("coverage: configuration %0.1f%%, input %0.1f%%, races %0.1f%%, flow %0.1f%%, output %0.1f%%, registers %0.1f%%, resets %0.1f%%",
             cfg_cg.get_coverage(), input_cg.get_coverage(), race_cg.get_coverage(), flow_cg.get_coverage(),
             output_cg.get_coverage(), register_cg.get_coverage(), reset_cg.get_coverage());
  endfunction

endclass
