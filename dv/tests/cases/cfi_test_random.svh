// constrained-random rounds of configuration, stimulus, memory behaviour and commits
class cfi_test_random extends cfi_test_base;

  cfi_tb_cfg random_cfg;
  int page;
  int refused;
  bit stop_noise;
  int noise_accesses;

  // register traffic beside the stimulus, each access checked by the monitor
  task noise();
    int reads[$];
    reads = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegEnsemble, RegFilter, RegGates,
              RegKernel, RegReject, RegFlash, RegLinePitch, RegGroupsAccepted, RegBeatsDiscarded, RegFramesDone};
    while (!stop_noise) begin
      logic [31:0] data;
      bit slverr;
      env.wait_cycles($urandom_range(50, 800));
      if (stop_noise) break;
      noise_accesses++;
      case ($urandom_range(0, 9))
        0, 1: env.read(reads[$urandom_range(0, reads.size() - 1)], data);
        2: env.write_reg(RegPowerThresh + 4 * $urandom_range(0, 3), $urandom);
        3: env.write_reg(RegIrqEnable, $urandom);
        4: env.write_reg(RegIrqStatus, $urandom);
        5: env.write_reg(RegGroupsAccepted + 4 * $urandom_range(0, NumCounters - 1), $urandom);
        6: if (env.model.enable)
             env.write(env.coef_addr(int'(env.model.active.page), $urandom_range(0, 4), $urandom_range(0, 31)),
                       $urandom, 4'hF, slverr);
        7: env.write('h060 + 4 * $urandom_range(0, 7), $urandom, 4'hF, slverr);
        8: env.write(RegEnsemble + 4 * $urandom_range(0, 12), $urandom, 4'h0, slverr);
        default: env.read(env.coef_addr($urandom_range(0, 1), $urandom_range(0, 4), $urandom_range(0, 31)), data);
      endcase
    end
  endtask

  // an output-side counter or the status bits cleared while a round's traffic runs
  task clear_under_traffic();
    env.wait_cycles($urandom_range(200, 4000));
    case ($urandom_range(0, 3))
      0: env.write_reg(RegFramesDone, 32'd0);
      1: env.write_reg(RegFlashLines, 32'd0);
      2: env.write_reg(RegAxiErrors, 32'd0);
      default: env.write_reg(RegIrqStatus, 32'h3F);
    endcase
  endtask

  function cfi_cfg_t draw();
    random_cfg.max_samples = arg("max_samples", 4096);
    random_cfg.max_groups = arg("max_groups", 3);
    if (!random_cfg.randomize()) error("configuration randomize failed");
    page = 1 - page;
    random_cfg.page = page[0];

    // flash settings that flag most lines in half the rounds
    if ($urandom_range(0, 1)) begin
      random_cfg.flash_count = $urandom_range(1, 4);
      random_cfg.flash_power = $urandom_range(0, 300);
    end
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
    env.stream.gap_percent = arg("gaps", $urandom_range(0, 30));
    env.memory.aw_ready_percent = arg("aw_ready", $urandom_range(30, 100));
    env.memory.w_ready_percent = arg("w_ready", $urandom_range(30, 100));
    env.memory.b_delay_max = arg("b_delay", $urandom_range(0, 60));
    env.memory.error_percent = arg("errors", $urandom_range(0, 1) * 5);
    $display("random: gaps %0d%%, AWREADY %0d%%, WREADY %0d%%, B delay up to %0d, errors %0d%%",
             env.stream.gap_percent, env.memory.aw_ready_percent, env.memory.w_ready_percent,
             env.memory.b_delay_max, env.memory.error_percent);
    cfg = draw();
    load(cfg);
    env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    fork
      noise();
    join_none
    for (int round = 0; round < rounds; round++) begin
      cfi_cfg_t next;
      int mode;
      $display("random: round %0d, %s", round, cfi_cfg_string(cfg));
      fork
        clear_under_traffic();
      join_none
      traffic(cfg);
      next = draw();
      mode = $urandom_range(0, 3);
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
      end else if (mode == 2) begin
        // abort somewhere inside the traffic
        env.wait_cycles($urandom_range(10, 3000));
        env.disable_block();
        env.stream.flush();
        env.wait_drained();
        load(next);
        env.program_cfg(next);
        env.commit();
        env.enable();
      end else begin
        // reset in mid-traffic, the coefficient store keeps its pages
        env.wait_cycles($urandom_range(10, 5000));
        env.apb.lock.get();
        env.reset_dut($urandom_range(1, 20));
        env.apb.lock.put();
        env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)));
        load(next);
        env.program_cfg(next);
        env.commit();
        env.enable();
      end
      cfg = next;
    end
    traffic(cfg);
    env.disable_block_when_idle();
    stop_noise = 1;
    env.wait_drained();
    $display("random: %0d coefficient writes refused, %0d register accesses beside the stimulus", refused,
             noise_accesses);
    expect_records(1);
  endtask

endclass
