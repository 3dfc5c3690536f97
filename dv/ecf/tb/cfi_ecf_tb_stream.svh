typedef struct packed {
  logic [1:0] tuser;
  logic [31:0] tdata;
} cfi_ecf_tb_beat_t;

typedef enum int {
  DataRandom,
  DataSmall,
  DataZero,
  DataOneSample,
  DataClutter,
  DataFullScale
} cfi_ecf_tb_data_e;

typedef enum int {
  FaultNone,
  FaultCutShort,
  FaultEarlyFrame,
  FaultMissingFrame,
  FaultLongFrame
} cfi_ecf_tb_fault_e;

// a run of beats as the source sends it, a block or stray beats
class cfi_ecf_tb_item;

  cfi_ecf_tb_beat_t beats[$];
  string label;

endclass

class cfi_ecf_tb_source;

  static function logic [15:0] clamp16(real value);
    int fixed;
    fixed = value >= 0.0 ? $rtoi(value + 0.5) : -$rtoi(-value + 0.5);
    if (fixed > 32767) fixed = 32767;
    if (fixed < -32768) fixed = -32768;
    return fixed[15:0];
  endfunction

  static function real uniform();
    return real'($urandom_range(0, 2000000)) / 1000000.0 - 1.0;
  endfunction

  // Tissue modes of slow temporal variation with random spatial weights, a Doppler tone with a random phase
  // per pixel, and noise. Samples are frame-major.
  static function void clutter(int frames, int pixels, ref logic [31:0] samples[]);
    int modes;
    real amplitude[VectorsMax];
    real frequency[VectorsMax];
    real blood;
    real blood_frequency;
    modes = $urandom_range(1, VectorsMax);
    for (int j = 0; j < modes; j++) begin
      amplitude[j] = 9000.0 / real'(1 << (2 * j));
      frequency[j] = 0.02 * real'(j) * uniform();
    end
    blood = real'($urandom_range(20, 300));
    blood_frequency = 0.5 * uniform();
    for (int p = 0; p < pixels; p++) begin
      real weight_re[VectorsMax];
      real weight_im[VectorsMax];
      real phase;
      for (int j = 0; j < modes; j++) begin
        weight_re[j] = uniform();
        weight_im[j] = uniform();
      end
      phase = 3.14159265 * uniform();
      for (int n = 0; n < frames; n++) begin
        real re;
        real im;
        re = blood * $cos(6.2831853 * blood_frequency * n + phase) + 4.0 * uniform();
        im = blood * $sin(6.2831853 * blood_frequency * n + phase) + 4.0 * uniform();
        for (int j = 0; j < modes; j++) begin
          real angle;
          angle = 6.2831853 * frequency[j] * n;
          re += amplitude[j] * (weight_re[j] * $cos(angle) - weight_im[j] * $sin(angle));
          im += amplitude[j] * (weight_re[j] * $sin(angle) + weight_im[j] * $cos(angle));
        end
        samples[n*pixels+p] = {clamp16(im), clamp16(re)};
      end
    end
  endfunction

  static function void data(cfi_ecf_tb_data_e kind, int frames, int pixels, ref logic [31:0] samples[]);
    int size;
    size = frames * pixels;
    samples = new[size];
    case (kind)
      DataClutter: clutter(frames, pixels, samples);
      DataZero: foreach (samples[i]) samples[i] = '0;
      DataOneSample: begin
        logic [15:0] i;
        logic [15:0] q;
        foreach (samples[s]) samples[s] = '0;
        i = 16'($urandom);
        q = 16'($urandom);
        if (i == 0 && q == 0) i = 16'd1;
        samples[$urandom_range(0, size - 1)] = {q, i};
      end
      DataSmall:
      foreach (samples[i])
        samples[i] = {16'($signed($urandom_range(0, 256)) - 128), 16'($signed($urandom_range(0, 256)) - 128)};
      DataFullScale:
      foreach (samples[i])
        samples[i] = {$urandom_range(0, 1) ? 16'h7FFF : 16'h8000, $urandom_range(0, 1) ? 16'h7FFF : 16'h8000};
      default: foreach (samples[i]) samples[i] = $urandom;
    endcase
  endfunction

  // A block as the source sends it, with one framing fault where asked. Position is the beat index for a
  // cut short block or an early frame start, and the frame for a missing frame start or a long frame.
  static function cfi_ecf_tb_item block(int frames, int pixels, cfi_ecf_tb_data_e kind = DataClutter,
                                        cfi_ecf_tb_fault_e fault = FaultNone, int position = 0,
                                        int extra = 1);
    cfi_ecf_tb_item item;
    logic [31:0] samples[];
    int size;
    item = new();
    size = frames * pixels;
    data(kind, frames, pixels, samples);
    for (int index = 0; index < size; index++) begin
      cfi_ecf_tb_beat_t beat;
      if (fault == FaultCutShort && index == position) break;
      beat.tdata = samples[index];
      beat.tuser[1] = index == 0;
      beat.tuser[0] = index == 0 ? 1'($urandom_range(0, 1)) : index % pixels == 0;
      if (fault == FaultEarlyFrame && index == position) beat.tuser[0] = 1'b1;
      if (fault == FaultMissingFrame && index == position * pixels) beat.tuser[0] = 1'b0;
      item.beats.push_back(beat);

      // extra beats at the end of a frame other than the last
      if (fault == FaultLongFrame && index == (position + 1) * pixels - 1)
        repeat (extra) begin
          beat.tdata = $urandom;
          beat.tuser = 2'b00;
          item.beats.push_back(beat);
        end
    end
    item.label = $sformatf("%s block N=%0d P=%0d %s@%0d", kind.name(), frames, pixels, fault.name(), position);
    return item;
  endfunction

  // beats without a block start, frame starts on some where asked
  static function cfi_ecf_tb_item stray(int count, bit frame_starts = 1);
    cfi_ecf_tb_item item;
    item = new();
    repeat (count) begin
      cfi_ecf_tb_beat_t beat;
      beat.tdata = $urandom;
      beat.tuser = {1'b0, frame_starts ? 1'($urandom_range(0, 1)) : 1'b0};
      item.beats.push_back(beat);
    end
    item.label = $sformatf("stray x%0d", count);
    return item;
  endfunction

endclass

class cfi_ecf_tb_driver;

  virtual cfi_ecf_in_if vif;
  std::mailbox #(cfi_ecf_tb_item) queue;
  int gap_percent;
  int gap_max;
  int pending;
  longint accepted;
  bit flush_request;

  function new(virtual cfi_ecf_in_if vif);
    this.vif = vif;
    queue = new();
    gap_percent = 0;
    gap_max = 4;
    pending = 0;
  endfunction

  function void send(cfi_ecf_tb_item item);
    pending++;
    void'(queue.try_put(item));
  endfunction

  function bit idle();
    return pending == 0;
  endfunction

  // drops what is queued and the beat in flight, used with reset
  function void flush();
    cfi_ecf_tb_item item;
    while (queue.try_get(item)) pending--;
    if (pending > 0) flush_request = 1;
  endfunction

  task run();
    cfi_ecf_tb_item item;
    vif.tvalid <= 1'b0;
    vif.tdata <= '0;
    vif.tuser <= '0;
    forever begin
      queue.get(item);
      flush_request = 0;
      foreach (item.beats[index]) begin
        if (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
          vif.tvalid <= 1'b0;
          repeat ($urandom_range(1, gap_max)) @(posedge vif.clk);
        end
        if (flush_request) break;
        vif.tvalid <= 1'b1;
        vif.tdata <= item.beats[index].tdata;
        vif.tuser <= item.beats[index].tuser;
        forever begin
          @(posedge vif.clk);
          if (flush_request) break;
          if (vif.rst_n === 1'b1 && vif.tready === 1'b1) break;
        end
        if (flush_request) break;
        accepted++;
        vif.tvalid <= 1'b0;
      end
      vif.tvalid <= 1'b0;
      flush_request = 0;
      pending--;
      if (pending < 0) pending = 0;
    end
  endtask

endclass

class cfi_ecf_tb_sink;

  virtual cfi_ecf_out_if vif;
  int ready_percent;
  int stall_percent;
  int stall_max;
  bit hold;

  function new(virtual cfi_ecf_out_if vif);
    this.vif = vif;
    ready_percent = 100;
    stall_percent = 0;
    stall_max = 200;
    hold = 0;
  endfunction

  // random backpressure, with occasional long stalls
  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (hold) vif.tready <= 1'b0;
      else if (stall_percent > 0 && $urandom_range(0, 999) < stall_percent) begin
        vif.tready <= 1'b0;
        repeat ($urandom_range(1, stall_max)) @(posedge vif.clk);
        vif.tready <= 1'b1;
      end else vif.tready <= $urandom_range(0, 99) < ready_percent;
    end
  endtask

endclass
