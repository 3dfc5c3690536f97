// ENABLE cleared with a firing open, at a firing start, at a firing's last beat, and set again before the stop
class cfi_das_test_disable extends cfi_das_test_base;

  task body();
    cfi_das_cfg_t cfg;
    int beats;
    bit slverr;
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 8), arg("samples", 64), arg("lines", 4), arg("depth", 32));
    beats = cfi_das_tb_cfg::beats(cfg);
    env.sink.ready_percent = arg("ready", 100);
    setup(cfg);

    // mid-firing: the partial firing goes, the complete ones come out, then STOPPED
    env.sink.hold = 1;
    send_firings(cfg, 3);
    wait_firings_complete(2);
    wait_position(beats / 2);
    env.disable_block();
    env.driver.flush();
    expect_status(StatusBusyBit, 1, "disable mid-firing with output held");
    expect_irq(IrqStopped, 0, "disable mid-firing with output held");
    env.sink.hold = 0;
    env.wait_drained();
    if (env.scoreboard.firings_seen != 2) error($sformatf("disable mid-firing: %0d firings out, 2 expected",
                                                          env.scoreboard.firings_seen));
    expect_counter(RegFiringsDropped, 1, "disable mid-firing");
    expect_counter(RegFiringsDone, 2, "disable mid-firing");
    expect_irq(IrqStopped, 1, "disable mid-firing");
    expect_status(StatusBusyBit, 0, "disable mid-firing");
    env.coverage.sample_event(EventStopped);
    env.write_reg(RegIrqStatus, 32'h3F);

    // a write of 0 while ENABLE is already 0 does not report a stop
    env.disable_block();
    expect_irq(IrqStopped, 0, "ENABLE written 0 while already 0");

    // on the edge that accepts a firing start: the firing opens and is dropped
    env.enable();
    send_firings(cfg, 1);
    env.wait_stream_idle();
    env.coverage.sample_race(RaceDisableAtStart);
    race_firing_start(cfg, 0, 0, RegControl, 32'h0, slverr);
    env.wait_stream_idle();
    env.wait_drained();
    expect_counter(RegFiringsDropped, 2, "disable at a firing start");
    expect_counter(RegFiringsDone, 3, "disable at a firing start");
    env.write_reg(RegIrqStatus, 32'h3F);

    // on the edge that accepts the last beat: the firing is complete and comes out
    env.enable();
    env.coverage.sample_race(RaceDisableAtLast);
    race_firing_end(cfg, 0, 0, RegControl, 32'h0, slverr);
    env.wait_drained();
    expect_counter(RegFiringsDone, 4, "disable at a last beat");
    expect_counter(RegFiringsDropped, 2, "disable at a last beat");
    expect_irq(IrqStopped, 1, "disable at a last beat");
    env.write_reg(RegIrqStatus, 32'h3F);

    // one beat before the last: dropped
    env.enable();
    race_firing_end(cfg, 0, -1, RegControl, 32'h0, slverr);
    env.wait_drained();
    expect_counter(RegFiringsDone, 4, "disable one beat before the last");
    expect_counter(RegFiringsDropped, 3, "disable one beat before the last");
    env.write_reg(RegIrqStatus, 32'h3F);

    // set again while firings drain: no stop report
    env.enable();
    env.sink.hold = 1;
    send_firings(cfg, 2);
    env.wait_stream_idle();
    env.disable_block();
    env.enable();
    env.sink.hold = 0;
    env.wait_drained();
    expect_irq(IrqStopped, 0, "enable set again before the pipeline emptied");
    expect_counter(RegFiringsDone, 6, "enable set again");
  endtask

endclass
