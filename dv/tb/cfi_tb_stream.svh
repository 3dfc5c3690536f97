typedef struct packed {
  logic [1:0] tuser;
  logic [31:0] tdata;
} cfi_beat_t;

typedef enum int {
  GroupGood,
  GroupEarlyFiring,
  GroupMissingFiring,
  GroupCutShort,
  GroupStray
} cfi_group_kind_e;

typedef enum int {
  DataRandom,
  DataSmall,
  DataZero,
  DataDoppler,
  DataAlternating,
  DataFullScale
} cfi_data_kind_e;

class cfi_tb_group;

  cfi_beat_t beats[$];
  string label;

endclass

class cfi_tb_source;

  static function logic [15:0] clamp16(real value);
    int fixed;
    fixed = value >= 0.0 ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
    if (fixed > 32767) fixed = 32767;
    if (fixed < -32768) fixed = -32768;
    return fixed[15:0];
  endfunction

  // one ensemble of slow-time samples
  static function void ensemble_data(cfi_data_kind_e kind, int ensemble, ref logic [31:0] samples[]);
    real amplitude;
    real slope;
    real curve;
    real tone;
    real frequency;
    real phase;
    samples = new[ensemble];
    amplitude = real'($urandom_range(0, 30000));
    slope = real'($urandom_range(0, 2000)) - 1000.0;
    curve = real'($urandom_range(0, 400)) - 200.0;
    tone = real'($urandom_range(1, 64));
    frequency = real'($urandom_range(0, 1000)) / 1000.0 - 0.5;
    phase = real'($urandom_range(0, 6283)) / 1000.0;
    for (int e = 0; e < ensemble; e++) begin
      logic [15:0] i;
      logic [15:0] q;
      case (kind)
        DataSmall: begin
          i = 16'($signed($urandom_range(0, 256)) - 128);
          q = 16'($signed($urandom_range(0, 256)) - 128);
        end
        DataZero: begin
          i = '0;
          q = '0;
        end
        DataDoppler: begin
          real x;
          real clutter;
          x = real'(e) - real'(ensemble - 1) / 2.0;
          clutter = amplitude + slope * x + curve * x * x;
          i = clamp16(clutter + tone * $cos(6.2831853 * frequency * e + phase)
                      + real'($urandom_range(0, 6)) - 3.0);
          q = clamp16(0.5 * clutter + tone * $sin(6.2831853 * frequency * e + phase)
                      + real'($urandom_range(0, 6)) - 3.0);
        end
        DataAlternating: begin
          i = (e % 2 == 0) ? 16'd20000 : -16'sd20000;
          q = '0;
        end
        DataFullScale: begin
          i = $urandom_range(0, 1) ? 16'h7FFF : 16'h8000;
          q = $urandom_range(0, 1) ? 16'h7FFF : 16'h8000;
        end
        default: begin
          i = 16'($urandom);
          q = 16'($urandom);
        end
      endcase
      samples[e] = {q, i};
    end
  endfunction

  // a group as the beamformer sends it, with one framing fault where asked
  static function cfi_tb_group make(cfi_cfg_t cfg, cfi_group_kind_e kind = GroupGood, int position = 0,
                                    cfi_data_kind_e data = DataRandom);
    cfi_tb_group group;
    int ensemble;
    int firing;
    int size;
    int length;
    logic [31:0] samples[];
    logic [31:0] slow[];
    group = new();
    ensemble = int'(cfg.ensemble);
    firing = int'(cfg.gates) * int'(cfg.beams);
    size = ensemble * firing;
    samples = new[size];
    for (int column = 0; column < firing; column++) begin
      ensemble_data(data, ensemble, slow);
      for (int e = 0; e < ensemble; e++) samples[e * firing + column] = slow[e];
    end
    length = (kind == GroupCutShort) ? position : size;
    for (int index = 0; index < length; index++) begin
      cfi_beat_t beat;
      beat.tdata = samples[index];
      beat.tuser[1] = index == 0;
      beat.tuser[0] = index == 0 ? 1'($urandom_range(0, 1)) : index % firing == 0;
      if (kind == GroupEarlyFiring && index == position) beat.tuser[0] = 1'b1;
      if (kind == GroupMissingFiring && index == position) beat.tuser[0] = 1'b0;
      group.beats.push_back(beat);
    end
    group.label = $sformatf("%s@%0d", kind.name(), position);
    return group;
  endfunction

  static function cfi_tb_group stray(int count);
    cfi_tb_group group;
    group = new();
    repeat (count) begin
      cfi_beat_t beat;
      beat.tdata = $urandom;
      beat.tuser = {1'b0, 1'($urandom_range(0, 1))};
      group.beats.push_back(beat);
    end
    group.label = $sformatf("stray x%0d", count);
    return group;
  endfunction

endclass

class cfi_stream_driver;

  virtual cfi_axis_if vif;
  std::mailbox #(cfi_tb_group) queue;
  int gap_percent;
  int gap_max;
  int pending;
  longint stalls;
  longint accepted;
  bit started;
  bit flush_request;

  function new(virtual cfi_axis_if vif);
    this.vif = vif;
    queue = new();
    gap_percent = 0;
    gap_max = 4;
    pending = 0;
    clear_stalls();
  endfunction

  function void clear_stalls();
    stalls = 0;
    started = 0;
  endfunction

  function void send(cfi_tb_group group);
    pending++;
    void'(queue.try_put(group));
  endfunction

  function bit idle();
    return pending == 0;
  endfunction

  // drops everything queued, used at reset
  function void flush();
    cfi_tb_group group;
    while (queue.try_get(group)) pending--;
    flush_request = 1;
  endfunction

  task run();
    cfi_tb_group group;
    vif.tvalid <= 1'b0;
    vif.tdata <= '0;
    vif.tuser <= '0;
    forever begin
      queue.get(group);
      flush_request = 0;
      foreach (group.beats[index]) begin
        if (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
          vif.tvalid <= 1'b0;
          repeat ($urandom_range(1, gap_max)) @(posedge vif.clk);
        end
        if (flush_request) break;
        vif.tvalid <= 1'b1;
        vif.tdata <= group.beats[index].tdata;
        vif.tuser <= group.beats[index].tuser;
        forever begin
          @(posedge vif.clk);
          if (flush_request) break;
          if (vif.rst_n && vif.tready) break;
          if (started) stalls++;
        end
        if (flush_request) break;
        started = 1;
        accepted++;
        vif.tvalid <= 1'b0;
      end
      vif.tvalid <= 1'b0;
      pending--;
      if (pending < 0) pending = 0;
    end
  endtask

endclass
