// register map: ID, reserved bits, read-only writes, unmapped addresses, counters, interrupt status and enables
class cfi_das_test_registers extends cfi_das_test_base;

  task expect_read(int addr, logic [31:0] value, string what);
    logic [31:0] data;
    env.read(addr, data);
    if (data !== value) error($sformatf("%s: %04h reads %08h, expected %08h", what, addr, data, value));
  endtask

  task map();
    cfi_das_cfg_t cfg;
    int offsets[$];
    logic [31:0] data[$];
    logic [31:0] widths[$];
    bit slverr;
    int unmapped[$];

    expect_read(RegId, 32'hDA50_0001, "ID");
    env.write(RegId, 32'h1234_5678, 4'hF, slverr);
    if (slverr) error("write to ID refused");
    expect_read(RegId, 32'hDA50_0001, "ID after a write");
    env.write(RegStatus, 32'hFFFF_FFFF, 4'hF, slverr);
    if (slverr) error("write to STATUS refused");

    // reset values of the shadows, then every bit written and read back within its field
    cfg = CfgReset;
    cfi_das_tb_cfg::image(cfg, offsets, data);
    foreach (offsets[i]) expect_read(offsets[i], data[i], "reset value");
    expect_read(RegControl, 32'h0, "CONTROL reset value");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE reset value");
    expect_read(RegLinePage, 32'h0, "LINE_PAGE reset value");
    widths = '{32'h7F, 32'hFFF, 32'h1F, 32'hFFF, 32'h7FFF_FFFF, 32'hFFFF, 32'h7FF_FFFF, 32'hF, 32'h1, 32'hFFFF_FFFF,
               32'hFFFF_FFFF};
    foreach (offsets[i]) begin
      logic [31:0] value;
      value = $urandom;
      env.write_reg(offsets[i], value);
      expect_read(offsets[i], value & widths[i], "shadow read back");
      env.write(offsets[i], 32'hFFFF_FFFF, 4'b0010, slverr);
      expect_read(offsets[i], (value | 32'h0000_FF00) & widths[i], "shadow byte strobe");
    end
    env.write_reg(RegIrqEnable, 32'hFFFF_FFFF);
    expect_read(RegIrqEnable, 32'h3F, "IRQ_ENABLE reserved bits");
    env.write_reg(RegIrqEnable, 32'h0);
    env.write_reg(RegLinePage, 32'hFFFF_FFFE);
    expect_read(RegLinePage, 32'h0, "LINE_PAGE reserved bits");

    // unmapped addresses complete with an error, read zero and change nothing
    unmapped = '{16'h0014, 16'h0018, 16'h001C, 16'h004C, 16'h0064, 16'h0100, 16'h0FFC, 16'h1A00, 16'h1C04,
                 16'h4000, 16'h7FFC};
    foreach (unmapped[i]) begin
      logic [31:0] value;
      env.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, slverr);
      if (slverr !== 1'b1) error($sformatf("write of unmapped %04h without PSLVERR", unmapped[i]));
      env.apb.access(1'b0, unmapped[i], '0, '0, value, slverr);
      if (slverr !== 1'b1 || value !== 32'h0)
        error($sformatf("read of unmapped %04h: %08h PSLVERR %b", unmapped[i], value, slverr));
    end

    // bits [1:0] of the address are ignored
    env.write_reg(RegShift | 16'h3, 32'h9);
    expect_read(RegShift | 16'h1, 32'h9, "address bits [1:0]");
    env.program_cfg(CfgReset);
  endtask

  // counters count, clear on any write and stay cleared; the status bits clear by W1C and drive the pins
  task counters();
    cfi_das_cfg_t cfg;
    logic [31:0] data;
    bit slverr;
    cfg = cfi_das_tb_cfg::fixed(8, 64, 1, 16);
    cfg.shift = 0;
    load(cfg);
    env.program_cfg(cfg);
    env.commit();

    // stray beats while disabled, then firings, a drop and saturated samples
    send_stray(9);
    env.wait_stream_idle();
    env.enable();
    send_firings(cfg, 2, 0, DataFullScale);
    env.send_firing(cfg, 0, DataRandom, 1'b0, 5);
    send_firings(cfg, 1);
    env.wait_drained();
    expect_counter(RegStrayBeats, 9, "stray beats");
    expect_counter(RegFiringsDone, 3, "firings done");
    expect_counter(RegFiringsDropped, 1, "firings dropped");
    env.read(RegSaturated, data);
    if (data != env.scoreboard.saturated_seen)
      error($sformatf("SATURATED reads %0d, %0d saturated samples seen", data, env.scoreboard.saturated_seen));
    if (env.scoreboard.saturated_seen == 0) error("counters: no saturated sample at full scale with s = 0");
    $display("registers: the counters saturate at 0xFFFFFFFF, which no test reaches (2^32 events); saturation is not checked");

    // interrupts stay low while disabled, then follow IRQ_STATUS & IRQ_ENABLE
    env.read(RegIrqStatus, data);
    if (data[5:0] !== 6'b001101) error($sformatf("IRQ_STATUS %02h, DONE, DROPPED and SATURATED expected", data[5:0]));
    if (env.apb_vif.irq_done !== 1'b0 || env.apb_vif.irq_error !== 1'b0) error("interrupt pins high with no enable");
    env.write_reg(RegIrqEnable, 32'h1);
    env.wait_cycles(12);
    if (env.apb_vif.irq_done !== 1'b1 || env.apb_vif.irq_error !== 1'b0) error("irq_done_o with DONE enabled");
    env.write_reg(RegIrqEnable, 32'h8);
    env.wait_cycles(12);
    if (env.apb_vif.irq_done !== 1'b0 || env.apb_vif.irq_error !== 1'b1) error("irq_error_o with SATURATED enabled");
    env.write_reg(RegIrqStatus, 32'h8);
    env.wait_cycles(12);
    if (env.apb_vif.irq_error !== 1'b0) error("irq_error_o after SATURATED cleared");
    env.write_reg(RegIrqEnable, 32'h3F);
    env.write_reg(RegIrqStatus, 32'hFFFF_FFFF);
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS after W1C");
    env.wait_cycles(12);
    if (env.apb_vif.irq_done !== 1'b0 || env.apb_vif.irq_error !== 1'b0) error("interrupt pins after W1C");

    // a write clears a counter whatever its data and strobes
    env.write(RegStrayBeats, 32'h0, 4'h0, slverr);
    if (slverr) error("counter clear refused");
    env.write(RegFiringsDone, 32'h1234, 4'h1, slverr);
    env.write(RegFiringsDropped, 32'hFFFF_FFFF, 4'hF, slverr);
    env.write(RegSaturated, 32'h0, 4'h8, slverr);
    expect_counter(RegStrayBeats, 0, "cleared");
    expect_counter(RegFiringsDone, 0, "cleared");
    expect_counter(RegFiringsDropped, 0, "cleared");
    expect_counter(RegSaturated, 0, "cleared");

    // a clear on the edge of a stray beat: the beat is counted after the clear
    env.disable_block();
    for (int offset = -1; offset <= 1; offset++) begin
      cfi_das_tb_beat_t beat;
      cfi_das_tb_item item;
      item = cfi_das_tb_source::stray(1);
      beat = item.beats[0];
      env.write_reg(RegStrayBeats, 0);
      env.wait_cycles(2 * env.EventLag);
      env.coverage.sample_race(RaceCounterClear);
      race(offset, beat, RegStrayBeats, 32'h0, slverr);
      // a clear after the beat may land before or after the count, which the model's window decides
      if (offset <= 0)
        expect_counter(RegStrayBeats, 1, $sformatf("clear %0d edges after a stray beat", offset));
    end

    // a W1C of DONE on the edge that takes a firing's last sample: DONE stays set
    env.enable();
    send_firings(cfg, 1);
    env.sink.manual = 1;
    env.out_vif.tready <= 1'b0;
    env.wait_cycles(1);
    // one sample at a time up to the last one
    while (!(env.out_vif.tvalid === 1'b1 && env.scoreboard.position == cfi_das_tb_cfg::outputs(cfg) - 1)) begin
      env.out_vif.tready <= 1'b1;
      env.wait_cycles(1);
      env.out_vif.tready <= 1'b0;
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
    env.write_reg(RegIrqStatus, 32'h3F);
    env.coverage.sample_race(RaceStatusClear);
    fork
      env.write_reg(RegIrqStatus, 32'h1);
      begin
        env.wait_cycles(1);
        env.out_vif.tready <= 1'b1;
        env.wait_cycles(1);
        env.out_vif.tready <= 1'b0;
      end
    join
    env.sink.manual = 0;
    env.wait_drained();
    expect_irq(IrqDone, 1, "W1C of DONE on the edge of the last sample");
  endtask

  task body();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "map";
    case (name)
      "map": map();
      "counters": counters();
      default: error($sformatf("registers: no case %s", name));
    endcase
    if (name == "map") begin
      cfi_das_cfg_t cfg;
      cfg = cfi_das_tb_cfg::fixed(4, 64, 1, 16);
      setup(cfg);
      send_firings(cfg, 1);
    end
  endtask

endclass
