class cfi_ecf_test_smoke extends cfi_ecf_test_base;

  task body();
    cfi_ecf_cfg_t cfg;
    cfg = cfi_ecf_tb_cfg::fixed(16, 64, 4, 4, 2);
    env.setup(cfg);
    send_blocks(cfg, 3);
    env.wait_drained();
    if (env.scoreboard.blocks_seen != 3) error($sformatf("%0d blocks out, 3 expected", env.scoreboard.blocks_seen));
    expect_counter(RegBlocksDone, 3, "smoke");
  endtask

endclass
