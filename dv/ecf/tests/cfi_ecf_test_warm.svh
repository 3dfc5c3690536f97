// warm start across reset, ENABLE and changes of N, each block checked against the model
class cfi_ecf_test_warm extends cfi_ecf_test_base;

  task body();
    cfi_ecf_cfg_t cfg;
    cfi_ecf_cfg_t other;
    logic [31:0] data;
    string name;
    if (!$value$plusargs("case=%s", name)) name = "reset";
    cfg = cfi_ecf_tb_cfg::fixed(16, 128, 6, 2, 3);
    cfg.start_mode = StartWarm;
    env.sink.ready_percent = arg("ready", 100);
    env.setup(cfg, 1);
    send_blocks(cfg, 3);
    if (name == "reset") begin
      // reset while blocks are in flight, then warm mode again with the same N and K
      wait_blocks_complete(2);
      wait_position(500);
      env.coverage.sample_reset(5);
      env.reset_dut();
      env.read(RegStatus, data);
      if (data[StatusWarmBit] !== 1'b0) error($sformatf("STATUS %08h after reset, warm valid set", data));
      env.write_reg(RegIrqEnable, 32'h3F);
      env.program_cfg(cfg);
      env.commit();
      env.enable();
      send_blocks(cfg, 3);
      env.wait_drained();
      expect_counter(RegBlocksDone, 3, "warm start after reset");
    end else begin
      // N changed between warm blocks, and back
      env.wait_stream_idle();
      other = cfg;
      other.frames = 6'd24;
      other.pixels = 12'd96;
      env.program_cfg(other);
      env.commit();
      send_blocks(other, 2);
      env.wait_stream_idle();
      env.program_cfg(cfg);
      env.commit();
      send_blocks(cfg, 2);
      env.wait_drained();

      // ENABLE cleared and set again clears the flag
      env.disable_block();
      env.wait_cycles(4);
      env.read(RegStatus, data);
      if (data[StatusWarmBit] !== 1'b0) error($sformatf("STATUS %08h while disabled, warm valid set", data));
      env.enable();
      send_blocks(cfg, 2);
      env.wait_drained();
    end
  endtask

endclass
