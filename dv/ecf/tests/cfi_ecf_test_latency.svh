// a lone block: output in full with DONE, its latency within S + T + N + 64, and a block that lowers N
class cfi_ecf_test_latency extends cfi_ecf_test_base;

  task lone(cfi_ecf_cfg_t cfg);
    longint latency;
    int bound;
    int size;
    int done_before;
    logic [31:0] data;
    size = int'(cfg.frames) * int'(cfg.pixels);
    env.write_reg(RegIrqStatus, 32'h3F);
    done_before = env.done_cycles.size();
    send_blocks(cfg, 1);
    env.wait_drained();
    if (env.done_cycles.size() != done_before + 1 || env.presented_cycles.size() != env.complete_cycles.size()) begin
      error("latency: the block did not come out");
      return;
    end
    latency = env.presented_cycles[$] - env.complete_cycles[$];
    bound = cfi_ecf_tb_timing::latency_bound(cfg);
    $display("latency: %s, %0d cycles from the last beat in to the first beat out, bound %0d (S=%0d), solve and pipeline %0d",
             cfi_ecf_cfg_string(cfg), latency, bound, size, latency - size);
    if (latency > bound) error($sformatf("latency %0d over the bound %0d", latency, bound));
    if (cfg.frames == 6'd32 && cfg.vectors == 4'd8 && cfg.iters == 5'd8 &&
        latency > size + cfi_ecf_tb_timing::SolveTarget + 32 + cfi_ecf_tb_timing::LatencyMargin)
      error($sformatf("latency %0d: T(32, 8, 8) over %0d cycles", latency, cfi_ecf_tb_timing::SolveTarget));
    env.read(RegIrqStatus, data);
    if (data[IrqDone] !== 1'b1) error("latency: DONE not set after a lone block");
    if (env.apb_vif.irq_done !== 1'b1) error("latency: irq_done_o low after a lone block with DONE enabled");
  endtask

  task body();
    cfi_ecf_cfg_t cfg;
    cfi_ecf_cfg_t lower;
    string name;
    if (!$value$plusargs("case=%s", name)) name = "lone";
    cfg = cfi_ecf_tb_cfg::fixed(arg("frames", 32), arg("pixels", 512), arg("vectors", 8), arg("iters", 8),
                                arg("rank", 4));
    env.sink.ready_percent = 100;
    env.setup(cfg, 1);
    if (name == "lone") begin
      lone(cfg);
      env.wait_cycles(5000);
      lone(cfg);
    end else begin
      // N lowered from 32 to 16 behind a block, both back to back
      lower = cfi_ecf_tb_cfg::fixed(16, int'(cfg.pixels), 6, 4, 2);
      send_blocks(cfg, 1);
      wait_position(10);
      env.program_cfg(lower);
      env.commit();
      send_blocks(lower, 1);
      env.wait_drained();
      if (env.scoreboard.blocks_seen != 2) error($sformatf("N lowered: %0d blocks out, 2 expected",
                                                           env.scoreboard.blocks_seen));
      lone(lower);
    end
  endtask

endclass
