// a lone firing with the beamforming side idle: its first sample within 128 cycles of its last beat
class cfi_das_test_latency extends cfi_das_test_base;

  task lone(cfi_das_cfg_t cfg);
    longint latency;
    logic [31:0] data;
    env.write_reg(RegIrqStatus, 32'h3F);
    send_firings(cfg, 1);
    env.wait_drained();
    if (env.presented_cycles.size() == 0 || env.last_beat_cycles.size() == 0) begin
      error("latency: the firing did not come out");
      return;
    end
    latency = env.presented_cycles[$] - env.last_beat_cycles[$];
    $display("latency: C=%0d N_in=%0d M=%0d N_out=%0d: %0d cycles from the last beat in to the first sample out, bound %0d",
             cfg.channels, cfg.samples, cfg.lines, cfg.depth, latency, cfi_das_tb_timing::LatencyBound);
    if (latency > cfi_das_tb_timing::LatencyBound)
      error($sformatf("latency %0d over the bound %0d", latency, cfi_das_tb_timing::LatencyBound));
    if (latency <= 0) error($sformatf("latency %0d: first sample before the last beat", latency));
    env.read(RegIrqStatus, data);
    if (data[IrqDone] !== 1'b1) error("latency: DONE not set after a lone firing");
    if (env.apb_vif.irq_done !== 1'b1) error("latency: irq_done_o low after a lone firing with DONE enabled");
  endtask

  task body();
    cfi_das_cfg_t cfg;
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 4), arg("samples", 64), arg("lines", 1), arg("depth", 16));
    env.sink.ready_percent = 100;
    setup(cfg);
    lone(cfg);
    env.wait_cycles(300);
    lone(cfg);
  endtask

endclass
