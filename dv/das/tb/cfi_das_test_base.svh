virtual class cfi_das_test_base;

  cfi_das_tb_env env;

  function void attach(cfi_das_tb_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  function void error(string text);
    cfi_das_tb_report::error(text);
  endfunction

  static function int arg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // a physical page for a set, loaded into the page the set names
  task load(cfi_das_cfg_t cfg, cfi_das_tb_geometry_e kind = GeometryLinear, int first = 0,
            cfi_das_tb_window_e window = WindowHann, int channels = ChannelsMax, real fit = 1.0);
    cfi_das_tb_page page;
    page = cfi_das_tb_geometry::physical(kind, cfg, first, window, fit);
    env.load_for(cfg, page, first, channels);
  endtask

  task setup(cfi_das_cfg_t cfg, cfi_das_tb_geometry_e kind = GeometryLinear, int first = 0);
    load(cfg, kind, first);
    env.start_with(cfg);
  endtask

  task send_firings(cfi_das_cfg_t cfg, int count, int first = 0, cfi_das_tb_data_e kind = DataRandom);
    repeat (count) env.send_firing(cfg, first, kind, 1'($urandom_range(0, 1)));
  endtask

  task send_stray(int count);
    env.send(cfi_das_tb_source::stray(count));
  endtask

  // waits until the model has taken a number of beats of the open firing
  task wait_position(int beats);
    while (!(cfi_das_tb_view::receiving(env.model) && cfi_das_tb_view::position(env.model) >= beats))
      env.wait_cycles(1);
  endtask

  // firings whose last beat the input has taken since the last reset
  task wait_firings_complete(int count);
    while (env.last_beat_cycles.size() < count) env.wait_cycles(1);
  endtask

  task wait_firings_out(int count);
    while (env.scoreboard.firings_seen < count) env.wait_cycles(1);
  endtask

  // a counter read once the lag has passed, against the test's own count
  task expect_counter(int offset, longint unsigned value, string what);
    logic [31:0] data;
    env.wait_cycles(2 * env.EventLag + 2);
    env.read(offset, data);
    if (data !== 32'(value)) error($sformatf("%s: %04h reads %0d, expected %0d", what, offset, data, value));
  endtask

  task expect_irq(int bit_index, bit value, string what);
    logic [31:0] data;
    env.wait_cycles(2 * env.EventLag + 2);
    env.read(RegIrqStatus, data);
    if (data[bit_index] !== value) error($sformatf("%s: IRQ_STATUS %02h, bit %0d expected %b", what, data[IrqW-1:0],
                                                   bit_index, value));
  endtask

  task expect_status(int bit_index, bit value, string what);
    logic [31:0] data;
    env.wait_cycles(2 * env.EventLag + 2);
    env.read(RegStatus, data);
    if (data[bit_index] !== value) error($sformatf("%s: STATUS %02h, bit %0d expected %b", what, data[7:0],
                                                   bit_index, value));
  endtask

  // a beat taken on edge a and an APB write completing on edge a + offset, driven directly while the source
  // is idle
  task race(int offset, cfi_das_tb_beat_t beat, int addr, logic [31:0] data, output bit slverr);
    int beat_delay;
    int write_delay;
    bit taken;
    beat_delay = offset < 1 ? 1 - offset : 0;
    write_delay = offset > 1 ? offset - 1 : 0;
    taken = 1;
    fork
      begin
        env.wait_cycles(beat_delay);
        env.in_vif.tvalid <= 1'b1;
        env.in_vif.tuser <= beat.tuser;
        env.in_vif.tdata <= beat.tdata;
        env.in_vif.mark_first <= beat.first;
        env.in_vif.mark_last <= beat.last;
        env.wait_cycles(1);
        if (env.in_vif.tready !== 1'b1) taken = 0;
        env.in_vif.tvalid <= 1'b0;
      end
      begin
        env.wait_cycles(write_delay);
        env.write(addr, data, 4'hF, slverr);
      end
    join
    if (!taken) error($sformatf("race: TREADY low on the edge of the beat, offset %0d", offset));
  endtask

  // a firing whose first beat meets a write, the rest sent by the source
  task race_firing_start(cfi_das_cfg_t cfg, int first, int offset, int addr, logic [31:0] data,
                         output bit slverr);
    cfi_das_tb_item item;
    cfi_das_tb_record record;
    cfi_das_tb_beat_t head;
    env.wait_stream_idle();
    record = new(int'(cfg.channels), int'(cfg.samples));
    record.fill(DataRandom);
    item = cfi_das_tb_source::firing(record, first, 1'b0);
    head = item.beats.pop_front();
    race(offset, head, addr, data, slverr);
    env.send(item);
  endtask

  // a firing whose last beat meets a write
  task race_firing_end(cfi_das_cfg_t cfg, int first, int offset, int addr, logic [31:0] data,
                       output bit slverr);
    cfi_das_tb_item item;
    cfi_das_tb_record record;
    cfi_das_tb_beat_t tail;
    record = new(int'(cfg.channels), int'(cfg.samples));
    record.fill(DataRandom);
    item = cfi_das_tb_source::firing(record, first, 1'b0);
    tail = item.beats.pop_back();
    env.send(item);
    env.wait_stream_idle();
    race(offset, tail, addr, data, slverr);
  endtask

  task run();
    env.start();
    env.reset_dut();
    body();
    env.finish();
  endtask

endclass
