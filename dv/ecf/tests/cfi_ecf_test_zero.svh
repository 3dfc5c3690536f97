// an all-zero block and a block with one nonzero sample, in fixed and adaptive rank modes
class cfi_ecf_test_zero extends cfi_ecf_test_base;

  task expect_last(int block, bit zero_block, string what);
    logic [31:0] data;
    env.wait_drained();
    env.read(RegLastBlock, data);
    if (zero_block) begin
      if (data[LastValidBit] !== 1'b1 || data[LastRankLsb+:RankW] !== '0)
        error($sformatf("%s: LAST_BLOCK %08h, rank 0 expected", what, data));
      if (env.scoreboard.ranks.size() <= block || env.scoreboard.ranks[block] != 0)
        error($sformatf("%s: rank on TUSER not 0", what));
    end
  endtask

  task body();
    cfi_ecf_cfg_t cfg;
    int block;
    cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 16), arg("pixels", 64), 8, 3, 6);
    block = 0;
    env.setup(cfg);
    for (int mode = 0; mode < 2; mode++) begin
      cfg.rank_mode = mode ? RankAdaptive : RankFixed;
      cfg.rank_min = mode ? 4'd0 : 4'd0;
      cfg.rank_max = 4'd6;
      cfg.tau = 16'h0000;
      env.program_cfg(cfg);
      env.commit();
      send_block(cfg, DataZero);
      expect_last(block++, 1, $sformatf("all-zero block, %s rank", mode ? "adaptive" : "fixed"));
      send_block(cfg, DataOneSample);
      expect_last(block++, 0, $sformatf("one nonzero sample, %s rank", mode ? "adaptive" : "fixed"));
      send_block(cfg, DataClutter);
      send_block(cfg, DataZero);
      expect_last(block + 1, 1, $sformatf("all-zero block after clutter, %s rank", mode ? "adaptive" : "fixed"));
      block += 2;

      // adaptive with a raised k_min still gives rank 0 on a zero trace
      if (mode) begin
        cfg.rank_min = 4'd3;
        env.program_cfg(cfg);
        env.commit();
        send_block(cfg, DataZero);
        expect_last(block++, 1, "all-zero block, adaptive rank with k_min 3");
      end
    end
  endtask

endclass
