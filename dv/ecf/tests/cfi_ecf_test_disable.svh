// ENABLE cleared with a block open, at a block start, at a block's last beat, and set again before the stop
class cfi_ecf_test_disable extends cfi_ecf_test_base;

  task body();
    cfi_ecf_cfg_t cfg;
    int size;
    cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 8), arg("pixels", 256), 4, 3, 2);
    size = int'(cfg.frames) * int'(cfg.pixels);
    env.sink.ready_percent = arg("ready", 100);
    env.setup(cfg);

    // mid-block: the partial block goes, the two complete ones come out, then STOPPED
    send_blocks(cfg, 3);
    wait_blocks_complete(2);
    wait_position(size / 2);
    env.disable_block();
    if (env.model.blocks.size() == 0) error("disable: no complete block left in the pipeline");
    env.driver.flush();
    env.wait_drained();
    wait_blocks_out(2);
    expect_counter(RegBlocksDropped, 1, "disable mid-block");
    expect_counter(RegBlocksDone, 2, "disable mid-block");
    expect_irq(IrqStopped, 1, "disable mid-block");
    env.write_reg(RegIrqStatus, 32'h3F);

    // on the edge that accepts a block start: the block opens and is dropped
    env.enable();
    send_blocks(cfg, 1);
    env.wait_stream_idle();
    env.coverage.sample_race(4);
    race_block_start(cfg, 0, RegControl, 32'h0);
    env.wait_stream_idle();
    expect_counter(RegBlocksDropped, 2, "disable at a block start");
    env.wait_drained();
    expect_counter(RegBlocksDone, 3, "disable at a block start");
    env.write_reg(RegIrqStatus, 32'h3F);

    // on the edge that accepts the last beat: the block is complete and comes out
    env.enable();
    env.coverage.sample_race(5);
    race_block_end(cfg, 0, RegControl, 32'h0);
    env.wait_drained();
    expect_counter(RegBlocksDone, 4, "disable at a last beat");
    expect_counter(RegBlocksDropped, 2, "disable at a last beat");
    expect_irq(IrqStopped, 1, "disable at a last beat");
    env.write_reg(RegIrqStatus, 32'h3F);

    // in the last frame of a block
    env.enable();
    send_blocks(cfg, 1);
    wait_position(size - int'(cfg.pixels) / 2);
    env.disable_block();
    env.wait_drained();
    expect_counter(RegBlocksDropped, 3, "disable in the last frame");
    env.write_reg(RegIrqStatus, 32'h3F);

    // set again while blocks drain: no stop report
    env.enable();
    send_blocks(cfg, 2);
    env.wait_stream_idle();
    env.disable_block();
    env.enable();
    env.wait_drained();
    expect_irq(IrqStopped, 0, "enable set again before the pipeline emptied");
    expect_counter(RegBlocksDone, 6, "enable set again");
  endtask

endclass
