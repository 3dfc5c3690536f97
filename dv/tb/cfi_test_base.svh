virtual class cfi_test_base;

  cfi_env env;

  function void attach(cfi_env env);
    this.env = env;
  endfunction

  pure virtual task body();

  // knobs that a test may set before reset
  virtual function void configure();
  endfunction

  function void error(string text);
    cfi_tb_report::error(text);
  endfunction

  static function int arg(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  static function string cfg_label(cfi_cfg_t cfg);
    return $sformatf("E=%0d G=%0d B=%0d F=%0d", cfg.ensemble, cfg.gates, cfg.beams, cfg.groups);
  endfunction

  // waits for the model to reach a beat of a slot of a frame
  task wait_model(int frame, int slot, int position = 0);
    forever begin
      if (env.model.frames_opened > frame + 1) break;
      if (env.model.frames_opened == frame + 1 && env.model.frame_open &&
          (env.model.slot > slot || (env.model.slot == slot && env.model.in_group &&
                                     env.model.position >= position))) break;
      env.wait_cycles(1);
    end
  endtask

  // one beat taken on edge a and an APB write completing on edge a + offset, both driven directly while the
  // stream driver is idle
  task race(int offset, logic [1:0] tuser, logic [31:0] tdata, int addr, logic [31:0] data);
    int beat_delay;
    int write_delay;
    beat_delay = offset < 1 ? 1 - offset : 0;
    write_delay = offset > 1 ? offset - 1 : 0;
    fork
      begin
        env.wait_cycles(beat_delay);
        env.axis_vif.tvalid <= 1'b1;
        env.axis_vif.tuser <= tuser;
        env.axis_vif.tdata <= tdata;
        env.wait_cycles(1);
        if (env.axis_vif.tready !== 1'b1) error("race: TREADY low, the beat was not taken on its edge");
        env.axis_vif.tvalid <= 1'b0;
      end
      begin
        env.wait_cycles(write_delay);
        env.write_reg(addr, data);
      end
    join
  endtask

  function void expect_records(longint minimum);
    if (env.scoreboard.records_matched < minimum)
      error($sformatf("only %0d records matched, at least %0d expected", env.scoreboard.records_matched,
                      minimum));
  endfunction

  task send_group(cfi_cfg_t cfg, cfi_group_kind_e kind = GroupGood, int position = 0,
                  cfi_data_kind_e data = DataRandom);
    env.send(cfi_tb_source::make(cfg, kind, position, data));
  endtask

  task send_groups(cfi_cfg_t cfg, int count, cfi_data_kind_e data = DataRandom);
    repeat (count) send_group(cfg, GroupGood, 0, data);
  endtask

  task check_stalls(string label, longint limit = 0);
    $display("throughput: %s stalls=%0d", label, env.stream.stalls);
    $display("stall limit: %0d cycles", limit);
    if (env.stream.stalls > limit)
      error($sformatf("throughput: %s stalled %0d cycles, limit %0d", label, env.stream.stalls, limit));
  endtask

  task run();
    configure();
    env.start();
    env.reset_dut();
    body();
    env.finish();
  endtask

endclass
