class cfi_test_smoke extends cfi_test_base;

  task body();
    cfi_cfg_t cfg;
    cfg = cfi_tb_cfg::fixed(8, 1, 64, 2, 2);
    env.setup(cfg);
    send_groups(cfg, 4);
    env.wait_drained();
    expect_records(4 * 64 * 2);
  endtask

endclass
