// a beat as the source sends it; first and last mark a firing's own beats for the testbench only
typedef struct packed {
  logic [TuserInW-1:0] tuser;
  logic [127:0] tdata;
  logic first;
  logic last;
} cfi_das_tb_beat_t;

typedef enum int {
  DataRandom,
  DataSmall,
  DataZero,
  DataFullScale,
  DataTone,
  DataImpulse
} cfi_das_tb_data_e;

// a run of beats: one firing, a cut-short firing or stray beats
class cfi_das_tb_item;

  cfi_das_tb_beat_t beats[$];
  string label;

endclass

// a firing's record, sample n of channel c at n * channels + c
class cfi_das_tb_record;

  int channels;
  int samples;
  logic [31:0] iq[];

  function new(int channels, int samples);
    this.channels = channels;
    this.samples = samples;
    iq = new[channels * samples];
  endfunction

  function void fill(cfi_das_tb_data_e kind);
    real frequency[ChannelsMax];
    real phase[ChannelsMax];
    real amplitude;
    foreach (frequency[c]) begin
      frequency[c] = cfi_das_tb_fixed::uniform(-0.2, 0.2);
      phase[c] = cfi_das_tb_fixed::uniform(0.0, 6.2831853);
    end
    amplitude = cfi_das_tb_fixed::uniform(1000.0, 30000.0);
    for (int n = 0; n < samples; n++)
      for (int c = 0; c < channels; c++) begin
        logic [31:0] value;
        case (kind)
          DataZero: value = '0;
          DataSmall: value = {16'($signed($urandom_range(0, 512)) - 256), 16'($signed($urandom_range(0, 512)) - 256)};
          DataFullScale:
          value = {$urandom_range(0, 1) ? 16'h7FFF : 16'h8000, $urandom_range(0, 1) ? 16'h7FFF : 16'h8000};
          DataTone: begin
            real angle;
            angle = 6.2831853 * frequency[c] * real'(n) + phase[c];
            value = {cfi_das_tb_fixed::clamp16(amplitude * $sin(angle)),
                     cfi_das_tb_fixed::clamp16(amplitude * $cos(angle))};
          end
          DataImpulse: value = '0;
          default: value = $urandom;
        endcase
        iq[n*channels+c] = value;
      end
    if (kind == DataImpulse)
      for (int c = 0; c < channels; c++)
        iq[$urandom_range(0, samples - 1)*channels+c] = {16'($urandom_range(0, 65535)), 16'sd20000};
  endfunction

endclass

class cfi_das_tb_source;

  // Beats of a record, time-major. Bits [10:1] of TUSER are don't-care after the first beat and carry junk
  // there. A firing cut short ends after keep beats.
  static function cfi_das_tb_item firing(cfi_das_tb_record record, int first_line, bit group, int keep = -1,
                                         bit junk = 1);
    cfi_das_tb_item item;
    int quads;
    int total;
    item = new();
    quads = record.channels / 4;
    total = quads * record.samples;
    if (keep < 0 || keep > total) keep = total;
    for (int index = 0; index < keep; index++) begin
      cfi_das_tb_beat_t beat;
      int n;
      int g;
      n = index / quads;
      g = index % quads;
      for (int j = 0; j < 4; j++) beat.tdata[32*j+:32] = record.iq[n*record.channels+4*g+j];
      if (index == 0) beat.tuser = {9'(first_line), group, 1'b1};
      else beat.tuser = {junk ? 10'($urandom) : 10'd0, 1'b0};
      beat.first = index == 0;
      beat.last = index == total - 1;
      item.beats.push_back(beat);
    end
    item.label = $sformatf("firing C=%0d N_in=%0d L=%0d group=%0d %0d of %0d beats", record.channels,
                           record.samples, first_line, group, keep, total);
    return item;
  endfunction

  // beats without a firing start
  static function cfi_das_tb_item stray(int count);
    cfi_das_tb_item item;
    item = new();
    repeat (count) begin
      cfi_das_tb_beat_t beat;
      beat.tdata = {$urandom, $urandom, $urandom, $urandom};
      beat.tuser = {10'($urandom), 1'b0};
      beat.first = 0;
      beat.last = 0;
      item.beats.push_back(beat);
    end
    item.label = $sformatf("stray x%0d", count);
    return item;
  endfunction

endclass

class cfi_das_tb_driver;

  virtual cfi_das_in_if vif;
  std::mailbox #(cfi_das_tb_item) queue;
  int gap_percent;
  int gap_max;
  int pending;
  longint accepted;
  bit flush_request;

  function new(virtual cfi_das_in_if vif);
    this.vif = vif;
    queue = new();
    gap_percent = 0;
    gap_max = 4;
    pending = 0;
  endfunction

  function void send(cfi_das_tb_item item);
    pending++;
    void'(queue.try_put(item));
  endfunction

  function bit idle();
    return pending == 0;
  endfunction

  // drops what is queued, and the beat on offer once it is taken or a reset withdraws it
  function void flush();
    cfi_das_tb_item item;
    while (queue.try_get(item)) pending--;
    if (pending > 0) flush_request = 1;
  endfunction

  task run();
    cfi_das_tb_item item;
    vif.tvalid <= 1'b0;
    vif.tdata <= '0;
    vif.tuser <= '0;
    vif.mark_first <= 1'b0;
    vif.mark_last <= 1'b0;
    forever begin
      queue.get(item);
      flush_request = 0;
      foreach (item.beats[index]) begin
        bit taken;
        if (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
          vif.tvalid <= 1'b0;
          repeat ($urandom_range(1, gap_max)) @(posedge vif.clk);
        end
        if (flush_request) break;
        vif.tvalid <= 1'b1;
        vif.mark_first <= item.beats[index].first;
        vif.mark_last <= item.beats[index].last;
        vif.tdata <= item.beats[index].tdata;
        vif.tuser <= item.beats[index].tuser;

        // a beat on offer is withdrawn only by a reset, as the stream rules allow
        taken = 0;
        forever begin
          @(posedge vif.clk);
          if (flush_request && vif.rst_n !== 1'b1) break;
          if (vif.rst_n === 1'b1 && vif.tready === 1'b1) begin
            taken = 1;
            break;
          end
        end
        if (taken) accepted++;
        vif.tvalid <= 1'b0;
        if (flush_request) break;
      end
      vif.tvalid <= 1'b0;
      flush_request = 0;
      pending--;
      if (pending < 0) pending = 0;
    end
  endtask

endclass

class cfi_das_tb_sink;

  virtual cfi_das_out_if vif;
  int ready_percent;
  int stall_percent;
  int stall_max;
  bit hold;

  // the test drives TREADY itself
  bit manual;

  function new(virtual cfi_das_out_if vif);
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
      if (manual) continue;
      if (hold) vif.tready <= 1'b0;
      else if (stall_percent > 0 && $urandom_range(0, 999) < stall_percent) begin
        vif.tready <= 1'b0;
        repeat ($urandom_range(1, stall_max)) @(posedge vif.clk);
        vif.tready <= 1'b1;
      end else vif.tready <= $urandom_range(0, 99) < ready_percent;
    end
  endtask

endclass
