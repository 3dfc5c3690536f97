// constrained-random rounds of configuration, stimulus, memory behaviour and commits
class cfi_test_random extends cfi_test_base;

  cfi_tb_cfg random_cfg;
  int page;
  int refused;

  function cfi_cfg_t draw();
    random_cfg.max_samples = arg("max_samples", 4096);
    random_cfg.max_groups = arg("max_groups", 3);
    if (!random_cfg.randomize()) error("configuration randomize failed");
    page = 1 - page;
    random_cfg.page = page[0];
    return random_cfg.value();
  endfunction

  task load(cfi_cfg_t cfg);
    cfi_basis_t coef;
    int count;
    if ($urandom_range(0, 1)) cfi_basis::random_orthonormal(int'(cfg.ensemble), int'(cfg.order), coef);
    else cfi_basis::polynomial(int'(cfg.ensemble), int'(cfg.order), coef);
    env.load_basis(int'(cfg.page), coef, count);
    refused += count;
  endtask

  task traffic(cfi_cfg_t cfg);
    int count;
    count = int'(cfg.groups) * $urandom_range(1, 2);
    for (int i = 0; i < count; i++) begin
      int size;
      int firing;
      int choice;
      firing = int'(cfg.gates) * int'(cfg.beams);
      size = int'(cfg.ensemble) * firing;
      choice = $urandom_range(0, 99);
      if (choice < 6) send_group(cfg, GroupEarlyFiring, firing * $urandom_range(0, int'(cfg.ensemble) - 1) +
                                 $urandom_range(1, firing - 1));
      else if (choice < 10) send_group(cfg, GroupMissingFiring, firing * $urandom_range(1, int'(cfg.ensemble) - 1));
      else if (choice < 15) send_group(cfg, GroupCutShort, $urandom_range(1, size - 1));
      else if (choice < 18) env.send(cfi_tb_source::stray($urandom_range(1, 20)));
      else send_group(cfg, GroupGood, 0, cfi_data_kind_e'($urandom_range(0, 5)));
    end
    for (int i = 0; i < int'(cfg.groups); i++) send_group(cfg, GroupGood, 0, DataDoppler);
  endtask

  task body();
    cfi_cfg_t cfg;
    int rounds;
    random_cfg = new();
    page = 1;
    rounds = arg("rounds", 4);
    env.stream.gap_percent = $urandom_range(0, 30);
    env.memory.aw_ready_percent = $urandom_range(30, 100);
    env.memory.w_ready_percent = $urandom_range(30, 100);
    env.memory.b_delay_max = $urandom_range(0, 60);
    env.memory.error_percent = $urandom_range(0, 1) * 5;
    $display("random: gaps %0d%%, AWREADY %0d%%, WREADY %0d%%, B delay up to %0d, errors %0d%%",
             env.stream.gap_percent, env.memory.aw_ready_percent, env.memory.w_ready_percent,
             env.memory.b_delay_max, env.memory.error_percent);
    cfg = draw();
    load(cfg);
    env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    for (int round = 0; round < rounds; round++) begin
      cfi_cfg_t next;
      int mode;
      $display("random: round %0d, %s", round, cfi_cfg_string(cfg));
      traffic(cfg);
      next = draw();
      mode = $urandom_range(0, 2);
      if (mode == 0) begin
        // commit pending while the last group of the round is sent
        while (env.stream.pending > 1) env.wait_cycles(1);
        load(next);
        env.program_cfg(next);
        env.commit();
      end else if (mode == 1) begin
        // disable once the input is in, which closes an open frame, then commit at once
        env.disable_block_when_idle();
        env.wait_drained();
        load(next);
        env.program_cfg(next);
        env.commit();
        env.enable();
      end else begin
        // abort somewhere inside the traffic
        env.wait_cycles($urandom_range(10, 3000));
        env.disable_block();
        env.stream.flush();
        env.wait_drained();
        load(next);
        env.program_cfg(next);
        env.commit();
        env.enable();
      end
      cfg = next;
    end
    traffic(cfg);
    env.disable_block_when_idle();
    env.wait_drained();
    $display("random: %0d coefficient writes refused", refused);
    expect_records(1);
  endtask

endclass
