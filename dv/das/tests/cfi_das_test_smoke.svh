class cfi_das_test_smoke extends cfi_das_test_base;

  task body();
    cfi_das_cfg_t cfg;
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 8), arg("samples", 64), arg("lines", 2), arg("depth", 16));
    setup(cfg);
    send_firings(cfg, 3);
    env.wait_drained();
    if (env.scoreboard.firings_seen != 3) error($sformatf("%0d firings out, 3 expected", env.scoreboard.firings_seen));
    expect_counter(RegFiringsDone, 3, "smoke");
    expect_counter(RegFiringsDropped, 0, "smoke");
    expect_irq(IrqDone, 1, "smoke");
    $display("smoke: %s, %0d samples out", cfi_das_tb_cfg::text(cfg), env.scoreboard.beats_seen);
  endtask

endclass
