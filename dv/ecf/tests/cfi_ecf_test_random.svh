// constrained-random rounds of configuration, data, faults, commits and flow control
class cfi_ecf_test_random extends cfi_ecf_test_base;

  cfi_ecf_tb_cfg random_cfg;
  bit stop_noise;

  task noise();
    int reads[$];
    reads = '{RegId, RegControl, RegStatus, RegIrqStatus, RegIrqEnable, RegFrames, RegSubspace, RegRank, RegLastBlock,
              RegRitzBase, RegBlocksDone, RegBlocksDropped, RegStrayBeats, RegSaturated};
    while (!stop_noise) begin
      logic [31:0] data;
      bit slverr;
      env.wait_cycles($urandom_range(50, 1500));
      if (stop_noise) break;
      case ($urandom_range(0, 7))
        0, 1, 2: env.read(reads[$urandom_range(0, reads.size() - 1)], data);
        3: env.write_reg(RegIrqEnable, $urandom & arg("irq_mask", 63));
        4: env.write_reg(RegIrqStatus, $urandom);
        5: env.write_reg(RegBlocksDone + 4 * $urandom_range(0, NumCounters - 1), $urandom);
        6: env.write(RegLastBlock + 4 * $urandom_range(0, 12), $urandom, 4'hF, slverr);
        default:
        env.read(cfi_ecf_tb_env::start_addr($urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 31)), data);
      endcase
    end
  endtask

  function cfi_ecf_cfg_t draw(int page);
    random_cfg.max_samples = arg("max_samples", 4096);
    random_cfg.max_iters = arg("max_iters", ItersMax);
    if (!random_cfg.randomize()) error("configuration randomize failed");
    random_cfg.page = page[0];
    return random_cfg.value();
  endfunction

  // loads a page once no block, set or request holds it
  task load(cfi_ecf_cfg_t cfg);
    int page;
    page = int'(cfg.start_page);
    while (env.model.page_in_use(page, env.cycle + 2) != 0) env.wait_cycles(16);
    env.load_basis(page, int'(cfg.frames), $urandom_range(0, 1));
  endtask

  task traffic(cfi_ecf_cfg_t cfg, int count);
    int size;
    int pixels;
    int frames;
    frames = int'(cfg.frames);
    pixels = int'(cfg.pixels);
    size = frames * pixels;
    for (int i = 0; i < count; i++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 5) send_block(cfg, DataRandom, FaultCutShort, $urandom_range(1, size - 1));
      else if (choice < 9) send_block(cfg, DataRandom, FaultEarlyFrame, $urandom_range(1, size - 1) | 1);
      else if (choice < 12) send_block(cfg, DataRandom, FaultMissingFrame, $urandom_range(1, frames - 1));
      else if (choice < 14) send_block(cfg, DataRandom, FaultLongFrame, $urandom_range(0, frames - 2), 1);
      else if (choice < 18) send_stray($urandom_range(1, 40));
      else if (choice < 30) send_block(cfg, cfi_ecf_tb_data_e'($urandom_range(0, 5)));
      else send_block(cfg, DataClutter);
    end
    send_block(cfg, DataClutter);
  endtask

  task body();
    cfi_ecf_cfg_t cfg;
    int rounds;
    int page;
    random_cfg = new();
    rounds = arg("rounds", 4);
    env.driver.gap_percent = arg("gaps", $urandom_range(0, 20));
    env.sink.ready_percent = arg("ready", $urandom_range(0, 1) ? 100 : $urandom_range(40, 100));
    env.sink.stall_percent = arg("stalls", $urandom_range(0, 3));
    $display("random: gaps %0d%%, output ready %0d%%, long stalls %0d per mille", env.driver.gap_percent,
             env.sink.ready_percent, env.sink.stall_percent);
    page = $urandom_range(0, 1);
    cfg = draw(page);
    env.load_basis(int'(cfg.start_page), int'(cfg.frames), $urandom_range(0, 1));
    env.write_reg(RegIrqEnable, 32'($urandom_range(0, 63)) & arg("irq_mask", 63));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    fork
      noise();
    join_none
    for (int round = 0; round < rounds; round++) begin
      cfi_ecf_cfg_t next;
      int mode;
      $display("random: round %0d, %s", round, cfi_ecf_cfg_string(cfg));
      traffic(cfg, $urandom_range(1, 4));
      page = 1 - page;
      next = draw(page);
      if (next.start_mode == StartWarm && $urandom_range(0, 1)) begin
        // same shape, so a warm start can follow
        next.frames = cfg.frames;
        next.pixels = cfg.pixels;
        next.vectors = cfg.vectors;
        next.start_mode = StartWarm;
        next.rank = next.rank > next.vectors - 2 ? next.vectors - 2 : next.rank;
        next.rank_min = 0;
        next.rank_max = next.vectors - 2;
      end
      mode = $urandom_range(0, 2);
      if (mode == 0) begin
        // a commit pending while the round's last block goes in, applied at the next block start
        while (env.driver.pending > 1) env.wait_cycles(1);
        load(next);
        env.program_cfg(next);
        env.commit();
      end else if (mode == 1) begin
        // disabled once the input is in, then a commit that applies at once
        env.wait_stream_idle();
        env.disable_block();
        env.wait_drained();
        load(next);
        env.program_cfg(next);
        env.commit();
        env.enable();
      end else begin
        // a commit behind the traffic, with the input drained first
        env.wait_stream_idle();
        load(next);
        env.program_cfg(next);
        env.commit();
      end
      cfg = next;
    end
    traffic(cfg, 1);
    env.wait_drained();
    stop_noise = 1;
  endtask

endclass
