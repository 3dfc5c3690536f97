virtual class cfi_ecf_test_base;

  cfi_ecf_tb_env env;

  function void attach(cfi_ecf_tb_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  function void error(string text);
    cfi_ecf_tb_report::error(text);
  endfunction

  static function int arg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  task send_block(cfi_ecf_cfg_t cfg, cfi_ecf_tb_data_e kind = DataClutter, cfi_ecf_tb_fault_e fault = FaultNone,
                  int position = 0, int extra = 1);
    env.send(cfi_ecf_tb_source::block(int'(cfg.frames), int'(cfg.pixels), kind, fault, position, extra));
  endtask

  task send_blocks(cfi_ecf_cfg_t cfg, int count, cfi_ecf_tb_data_e kind = DataClutter);
    repeat (count) send_block(cfg, kind);
  endtask

  task send_stray(int count, bit frame_starts = 1);
    env.send(cfi_ecf_tb_source::stray(count, frame_starts));
  endtask

  // waits until the model has taken a number of beats of the open block
  task wait_position(int beats);
    while (!(env.model.open && env.model.position >= beats)) env.wait_cycles(1);
  endtask

  task wait_blocks_complete(int count);
    while (env.model.blocks_completed < count) env.wait_cycles(1);
  endtask

  task wait_blocks_out(int count);
    while (env.scoreboard.blocks_seen < count) env.wait_cycles(1);
  endtask

  // a counter read now against an exact value, once the model's window has passed
  task expect_counter(int offset, longint unsigned value, string what);
    logic [31:0] data;
    env.wait_cycles(2 * env.EventLag + 2);
    env.read(offset, data);
    if (data !== 32'(value)) error($sformatf("%s: %03h reads %0d, expected %0d", what, offset, data, value));
  endtask

  task expect_irq(int bit_index, bit value, string what);
    logic [31:0] data;
    env.wait_cycles(2 * env.EventLag + 2);
    env.read(RegIrqStatus, data);
    if (data[bit_index] !== value) error($sformatf("%s: IRQ_STATUS %02h, bit %0d expected %b", what, data[IrqW-1:0],
                                                   bit_index, value));
  endtask

  // a beat taken on edge a and an APB write completing on edge a + offset, driven directly while the source
  // is idle; returns 0 when TREADY was low at the beat's edge
  task race(int offset, cfi_ecf_tb_beat_t beat, int addr, logic [31:0] data, output bit taken);
    int beat_delay;
    int write_delay;
    beat_delay = offset < 1 ? 1 - offset : 0;
    write_delay = offset > 1 ? offset - 1 : 0;
    taken = 1;
    fork
      begin
        env.wait_cycles(beat_delay);
        env.in_vif.tvalid <= 1'b1;
        env.in_vif.tuser <= beat.tuser;
        env.in_vif.tdata <= beat.tdata;
        env.wait_cycles(1);
        if (env.in_vif.tready !== 1'b1) taken = 0;
        env.in_vif.tvalid <= 1'b0;
      end
      begin
        env.wait_cycles(write_delay);
        env.write_reg(addr, data);
      end
    join
    if (!taken) error($sformatf("race: TREADY low on the edge of the beat, offset %0d", offset));
  endtask

  // a block whose first beat meets a write, the rest sent by the source
  task race_block_start(cfi_ecf_cfg_t cfg, int offset, int addr, logic [31:0] data,
                        cfi_ecf_tb_data_e kind = DataClutter);
    cfi_ecf_tb_item item;
    cfi_ecf_tb_beat_t first;
    bit taken;
    env.wait_stream_idle();
    item = cfi_ecf_tb_source::block(int'(cfg.frames), int'(cfg.pixels), kind);
    first = item.beats.pop_front();
    race(offset, first, addr, data, taken);
    env.send(item);
  endtask

  // a block whose last beat meets a write
  task race_block_end(cfi_ecf_cfg_t cfg, int offset, int addr, logic [31:0] data,
                      cfi_ecf_tb_data_e kind = DataClutter);
    cfi_ecf_tb_item item;
    cfi_ecf_tb_beat_t last;
    bit taken;
    item = cfi_ecf_tb_source::block(int'(cfg.frames), int'(cfg.pixels), kind);
    last = item.beats.pop_back();
    env.send(item);
    env.wait_stream_idle();
    race(offset, last, addr, data, taken);
  endtask

  task run();
    env.start();
    env.reset_dut();
    body();
    env.finish();
  endtask

endclass
