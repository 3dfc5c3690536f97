class cfi_test_throughput extends cfi_test_base;

  task body();
    cfi_cfg_t cfg;
    int count;
    if ($test$plusargs("random")) begin
      cfi_tb_cfg random_cfg;
      random_cfg = new();
      random_cfg.max_groups = 2;
      if (!random_cfg.randomize()) error("configuration randomize failed");
      cfg = random_cfg.value();
      count = 2 * int'(cfg.groups) + 1;
    end else begin
      cfg = cfi_tb_cfg::fixed(arg("ens", 16), arg("order", 1), arg("gates", 512), arg("beams", 4),
                              arg("groups", 1), arg("ka", 3), arg("kl", 3));
      count = arg("count", 3);
    end
    env.setup(cfg);
    send_groups(cfg, count);
    env.wait_stream_idle();
    check_stalls(cfi_cfg_string(cfg));
    env.wait_drained();
    expect_records(longint'(count / int'(cfg.groups)) * cfg.groups * cfg.beams * cfg.gates);
  endtask

endclass
