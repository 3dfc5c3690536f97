// commits at block boundaries and the requests that meet them on one edge
class cfi_ecf_test_commit extends cfi_ecf_test_base;

  cfi_ecf_cfg_t cfg_a;
  cfi_ecf_cfg_t cfg_b;
  cfi_ecf_cfg_t cfg_c;

  task expect_rank(int rank, string what);
    logic [31:0] data;
    env.wait_drained();
    env.read(RegLastBlock, data);
    if (data[LastValidBit] !== 1'b1 || int'(data[LastRankLsb+:RankW]) != rank)
      error($sformatf("%s: LAST_BLOCK %08h, rank %0d expected", what, data, rank));
  endtask

  // blocks of A in flight, B committed behind them and applied at the next block start
  task boundary();
    env.setup(cfg_a);
    send_blocks(cfg_a, 2);
    wait_position(100);
    env.program_cfg(cfg_b);
    env.commit();
    env.wait_stream_idle();
    send_blocks(cfg_b, 2);
    env.wait_drained();
    expect_rank(int'(cfg_b.rank), "commit at a block boundary");
  endtask

  // a COMMIT write completing one edge before, on and after the edge of a block start
  task block_edge();
    cfi_ecf_cfg_t current;
    cfi_ecf_cfg_t next;
    env.setup(cfg_a);
    send_blocks(cfg_a, 1);
    current = cfg_a;
    for (int offset = -1; offset <= 1; offset++) begin
      next = current == cfg_a ? cfg_b : cfg_a;
      env.wait_stream_idle();
      env.program_cfg(next);
      env.wait_cycles(2);
      if (offset == 0) env.coverage.sample_race(1);

      // a request written before the start applies to it, one written on or after it to the next start
      race_block_start(offset < 0 ? next : current, offset, RegControl, 32'h3);
      send_blocks(next, 1);
      env.wait_drained();
      expect_rank(int'(next.rank), $sformatf("commit %0d edges from a block start", offset));
      current = next;
    end
  endtask

  // a new request written on the edge where the earlier one applies
  task back_to_back();
    env.setup(cfg_a);
    send_blocks(cfg_a, 1);
    env.wait_stream_idle();
    env.program_cfg(cfg_b);
    env.commit();
    env.program_cfg(cfg_c);
    env.wait_cycles(2);
    env.coverage.sample_race(2);
    race_block_start(cfg_b, 0, RegControl, 32'h3);
    env.wait_stream_idle();
    send_blocks(cfg_c, 1);
    env.wait_drained();
    expect_rank(int'(cfg_c.rank), "back-to-back commits");
  endtask

  // an illegal set is refused, the active set stays and blocks go on with it
  task refused();
    cfi_ecf_cfg_t bad;
    logic [31:0] data;
    env.setup(cfg_a);
    send_blocks(cfg_a, 1);
    bad = cfg_b;
    bad.vectors = VectorsW'(int'(bad.frames) - 1);
    env.program_cfg(bad);
    env.commit();
    expect_irq(IrqConfig, 1, "illegal set");
    env.read(RegControl, data);
    if (data[CtrlCommitBit] !== 1'b0) error("illegal set: request still pending");
    send_blocks(cfg_a, 1);
    bad = cfg_b;
    bad.pixels = 12'd2048;
    bad.frames = 6'd16;
    env.program_cfg(bad);
    env.commit();
    bad = cfg_b;
    bad.rank_min = 4'd2;
    bad.rank_max = 4'd1;
    env.program_cfg(bad);
    env.commit();
    send_blocks(cfg_a, 1);
    env.wait_drained();
    expect_counter(RegBlocksDone, 3, "blocks after refused commits");
  endtask

  // a shadow write completing on the edge that applies a pending request lands after it
  task shadow_race();
    cfi_ecf_cfg_t late;
    env.setup(cfg_a);
    send_blocks(cfg_a, 1);
    env.wait_stream_idle();
    env.program_cfg(cfg_b);
    env.commit();
    env.wait_cycles(2);
    env.coverage.sample_race(0);
    late = cfg_b;
    late.rank = 4'd0;
    race_block_start(cfg_b, 0, RegRank, (32'(late.rank_max) << RankMaxLsb) | 32'(late.rank));
    env.wait_drained();
    expect_rank(int'(cfg_b.rank), "shadow write at a commit");
    env.commit();
    send_blocks(cfg_b, 1);
    env.wait_drained();
    expect_rank(0, "shadow write applied by the next commit");
  endtask

  // ENABLE and COMMIT in one write wait for the first block start; a commit applies at once while disabled
  task enable_commit();
    logic [31:0] data;
    env.load_basis(int'(cfg_a.start_page), int'(cfg_a.frames));
    env.load_basis(int'(cfg_b.start_page), int'(cfg_b.frames));
    env.write_reg(RegIrqEnable, 32'h3F);
    env.program_cfg(cfg_a);
    env.commit();
    env.wait_cycles(3);
    env.read(RegControl, data);
    if (data[CtrlCommitBit] !== 1'b0) error("commit while disabled still pending");
    env.program_cfg(cfg_b);
    env.coverage.sample_race(3);
    env.write_reg(RegControl, 32'h3);
    env.wait_cycles(5);
    env.read(RegControl, data);
    if (data[CtrlCommitBit] !== 1'b1) error("ENABLE and COMMIT in one write: request not pending");
    send_blocks(cfg_b, 1);
    env.wait_drained();
    expect_rank(int'(cfg_b.rank), "ENABLE and COMMIT in one write");

    // clearing ENABLE with a request pending applies it on the next edge
    env.program_cfg(cfg_a);
    env.commit();
    env.coverage.sample_race(9);
    env.disable_block();
    env.wait_cycles(3);
    env.read(RegControl, data);
    if (data[CtrlCommitBit] !== 1'b0) error("request pending after ENABLE was cleared");
    env.enable();
    send_blocks(cfg_a, 1);
    env.wait_drained();
    expect_rank(int'(cfg_a.rank), "request applied by clearing ENABLE");
  endtask

  // A change of N, P or K behind back-to-back blocks with the output unstalled. The stalls of one commit add
  // up to at most P_old·N_old + T(N_old, K_old, I_old) cycles; this task checks the longest of them.
  task reshape(int pair);
    cfi_ecf_cfg_t first;
    cfi_ecf_cfg_t second;
    longint bound;
    case (pair)
      0: begin
        first = cfi_ecf_tb_cfg::fixed(32, 512, 8, 8, 4);
        second = cfi_ecf_tb_cfg::fixed(16, 512, 6, 4, 2);
      end
      1: begin
        first = cfi_ecf_tb_cfg::fixed(8, 256, 2, 1, 0);
        second = cfi_ecf_tb_cfg::fixed(32, 512, 8, 8, 5);
      end
      default: begin
        first = cfi_ecf_tb_cfg::fixed(16, 1024, 4, 4, 2);
        second = cfi_ecf_tb_cfg::fixed(16, 128, 4, 2, 1);
      end
    endcase
    env.sink.ready_percent = 100;
    env.driver.gap_percent = 0;
    env.setup(first, 1);
    send_blocks(first, 2);
    wait_blocks_complete(1);
    wait_position(16);
    env.program_cfg(second);
    env.commit();
    send_blocks(second, 2);
    env.wait_drained();
    bound = longint'(first.frames) * longint'(first.pixels) + cfi_ecf_tb_timing::solve_of(first);
    $display("reshape: %s to %s, longest stall %0d cycles, bound %0d", cfi_ecf_cfg_string(first),
             cfi_ecf_cfg_string(second), env.stall_longest, bound);
    if (env.stall_longest > bound) error($sformatf("reshape: stall of %0d cycles over %0d", env.stall_longest, bound));
    if (env.scoreboard.blocks_seen != 4) error($sformatf("reshape: %0d blocks out, 4 expected", env.scoreboard.blocks_seen));
  endtask

  task body();
    string name;
    cfg_a = cfi_ecf_tb_cfg::fixed(8, 128, 4, 2, 1, 0);
    cfg_b = cfi_ecf_tb_cfg::fixed(16, 64, 6, 3, 3, 1);
    cfg_c = cfi_ecf_tb_cfg::fixed(12, 96, 3, 2, 0, 1);
    cfg_c.gain = 4'd2;
    if (!$value$plusargs("case=%s", name)) name = "boundary";
    env.load_basis(1, int'(cfg_b.frames), 1);
    case (name)
      "boundary": boundary();
      "edge": block_edge();
      "back_to_back": back_to_back();
      "refused": refused();
      "shadow_race": shadow_race();
      "enable_commit": enable_commit();
      "reshape": reshape(arg("pair", 0));
      default: error($sformatf("commit: no case %s", name));
    endcase
  endtask

endclass
