class cfi_model_frame;

  cfi_cfg_t cfg;
  int index;
  int num_lines;
  cfi_acf_val_t lines[][];
  bit line_valid[];
  bit aborted;

  function new(cfi_cfg_t cfg, int index);
    this.cfg = cfg;
    this.index = index;
    num_lines = int'(cfg.groups) * int'(cfg.beams);
    lines = new[num_lines];
    line_valid = new[num_lines];
    foreach (line_valid[l]) line_valid[l] = 0;
    aborted = 0;
  endfunction

endclass

class cfi_model_output;

  cfi_avg_model avg;
  cfi_est_model est;
  int addr_width;

  function new(int addr_width);
    this.addr_width = addr_width;
    avg = new();
    est = new();
  endfunction

  function longint unsigned wrap(longint unsigned addr);
    if (addr_width >= 64) return addr;
    return addr & ((64'd1 << addr_width) - 1);
  endfunction

  static function bit flow_flag(cfi_cfg_t cfg, int phase, int power, int variance);
    int magnitude;
    bit reject;
    magnitude = phase < 0 ? -phase : phase;
    reject = magnitude <= int'(cfg.vel_limit) && power >= int'(cfg.tissue_power);
    return power >= int'(cfg.power_thresh) && variance <= int'(cfg.var_thresh) && !reject;
  endfunction

  static function logic [31:0] pack_record(int phase, int power, int variance, bit flow, bit flash);
    logic [31:0] record;
    record[11:0] = phase[11:0];
    record[21:12] = power[9:0];
    record[29:22] = variance[7:0];
    record[30] = flow;
    record[31] = flash;
    return record;
  endfunction

  function void line_bursts(cfi_cfg_t cfg, int frame, int line, ref cfi_exp_burst_t bursts[$]);
    longint unsigned addr;
    int remaining;
    addr = wrap(cfg.grid_base + longint'(line) * cfg.line_pitch);
    remaining = (int'(cfg.gates) + 3) / 4;
    while (remaining > 0) begin
      int room;
      int beats;
      room = (4096 - int'(addr % 4096)) / 16;
      beats = remaining;
      if (beats > AxiMaxBurst) beats = AxiMaxBurst;
      if (beats > room) beats = room;
      bursts.push_back('{addr: addr, len: beats - 1, frame: frame, line: line});
      addr = wrap(addr + 16 * beats);
      remaining -= beats;
    end
  endfunction

  // estimates, flags and addresses of every valid line of a closed frame
  function void close(cfi_model_frame frame, ref cfi_exp_record_t records[$],
                      ref cfi_exp_burst_t bursts[$], output int flash_lines);
    cfi_sum_val_t sums[][];
    cfi_cfg_t cfg;
    int gates;
    cfg = frame.cfg;
    gates = int'(cfg.gates);
    flash_lines = 0;
    avg.run(gates, int'(cfg.kernel_axial), int'(cfg.kernel_lateral), frame.num_lines, frame.lines,
            frame.line_valid, sums);
    for (int line = 0; line < frame.num_lines; line++) begin
      int phase[];
      int power[];
      int variance[];
      int count;
      bit flash;
      if (!frame.line_valid[line]) continue;
      phase = new[gates];
      power = new[gates];
      variance = new[gates];
      count = 0;
      for (int gate = 0; gate < gates; gate++) begin
        int gate_phase;
        int gate_power;
        int gate_variance;
        est.run(sums[line][gate].r0, sums[line][gate].r1_re, sums[line][gate].r1_im,
                sums[line][gate].taps, int'(cfg.ensemble), gate_phase, gate_power, gate_variance);
        phase[gate] = gate_phase;
        power[gate] = gate_power;
        variance[gate] = gate_variance;
        if (gate_power >= int'(cfg.flash_power)) count++;
      end
      flash = cfg.flash_count != 0 && count >= int'(cfg.flash_count);
      if (flash) flash_lines++;
      for (int gate = 0; gate < gates; gate++) begin
        cfi_exp_record_t record;
        record.addr = wrap(cfg.grid_base + longint'(line) * cfg.line_pitch + 4 * gate);
        record.data = pack_record(phase[gate], power[gate], variance[gate],
                                  flow_flag(cfg, phase[gate], power[gate], variance[gate]), flash);
        record.frame = frame.index;
        record.line = line;
        record.gate = gate;
        records.push_back(record);
      end
      line_bursts(cfg, frame.index, line, bursts);
    end
  endfunction

endclass
