// corner cases of the set and of reconfiguration
class cfi_ecf_test_corner extends cfi_ecf_test_base;

  task body();
    cfi_ecf_cfg_t cfg;
    cfi_ecf_cfg_t next;
    string name;
    if (!$value$plusargs("case=%s", name)) name = "tight";
    case (name)
      // K = N - 2 at the smallest N
      "tight": begin
        cfg = cfi_ecf_tb_cfg::fixed(8, 256, 6, 4, 4);
        env.setup(cfg, 1);
        send_blocks(cfg, 2);
        send_block(cfg, DataRandom);
        env.wait_stream_idle();
        cfg.rank_mode = RankAdaptive;
        cfg.rank_min = 4'd1;
        cfg.rank_max = 4'd4;
        cfg.tau = 16'h0400;
        env.program_cfg(cfg);
        env.commit();
        send_blocks(cfg, 2);
        send_block(cfg, DataRandom);
      end
      // the largest blocks, P·N = 16,384
      "largest": begin
        cfg = cfi_ecf_tb_cfg::fixed(32, 512, 8, 8, 6);
        env.setup(cfg, 1);
        send_blocks(cfg, 2);
        env.wait_stream_idle();
        next = cfi_ecf_tb_cfg::fixed(8, 2048, 4, 4, 2, 1);
        env.load_basis(1, 8);
        env.program_cfg(next);
        env.commit();
        send_blocks(next, 2);
        send_block(next, DataFullScale);
        env.wait_stream_idle();
        next.gain = 4'd6;
        env.program_cfg(next);
        env.commit();
        send_block(next, DataSmall);
      end
      // a commit landing while earlier blocks still drain against a slow output
      "drain": begin
        cfg = cfi_ecf_tb_cfg::fixed(16, 256, 4, 3, 2);
        next = cfi_ecf_tb_cfg::fixed(24, 128, 6, 2, 3, 1);
        next.gain = 4'd3;
        env.load_basis(1, 24, 1);
        env.sink.ready_percent = 30;
        env.setup(cfg);
        send_blocks(cfg, 3);
        wait_blocks_complete(2);
        env.program_cfg(next);
        env.commit();
        env.wait_stream_idle();
        if (env.model.blocks.size() == 0) error("drain: no block draining when the commit landed");
        send_blocks(next, 2);
        env.wait_stream_idle();
        env.program_cfg(cfg);
        env.commit();
        send_blocks(cfg, 1);
      end
      // a block cut short by the source, then good blocks
      "cut_short": begin
        cfg = cfi_ecf_tb_cfg::fixed(8, 64, 4, 2, 2);
        env.setup(cfg);
        send_block(cfg, DataClutter, FaultCutShort, 300);
        send_blocks(cfg, 2);
      end
      // saturated samples held on the output: counted once each is taken, not before
      "saturate_hold": begin
        logic [31:0] data;
        cfg = cfi_ecf_tb_cfg::fixed(8, 64, 2, 1, 0);
        cfg.gain = 4'd15;
        env.setup(cfg);
        env.write_reg(RegIrqEnable, 32'(IrqDoneMask));
        env.sink.hold = 1;
        send_block(cfg, DataFullScale);
        while (env.out_vif.tvalid !== 1'b1) env.wait_cycles(1);
        env.wait_cycles(200);
        env.read(RegSaturated, data);
        env.read(RegIrqStatus, data);
        env.sink.hold = 0;
        env.wait_drained();
        expect_counter(RegSaturated, 512, "saturated samples");
      end
      // the output held while four of the largest blocks arrive, so the block store fills to the last sample
      "store_full": begin
        cfg = cfi_ecf_tb_cfg::fixed(32, 512, 2, 1, 0);
        env.setup(cfg);
        env.sink.hold = 1;
        send_blocks(cfg, 4);
        env.wait_cycles(90000);
        env.sink.hold = 0;
      end
      default: error($sformatf("corner: no case %s", name));
    endcase
    env.wait_drained();
  endtask

endclass
