// register map, counters, W1C and shadow behaviour
class cfi_test_registers extends cfi_test_base;

  task check_map();
    logic [31:0] data;
    bit slverr;
    int offsets[$];
    logic [31:0] values[$];

    // reset values, then every shadow written with ones and read back masked
    for (int offset = 0; offset < 'h100; offset += 4) env.read(offset, data);
    env.read(env.coef_addr(1, 4, 31), data);
    env.read('h7FC, data);
    env.read(RegCoefBase + 5 * RegCoefVectorStride, data);
    for (int offset = RegEnsemble; offset <= RegLinePitch; offset += 4) begin
      env.write(offset, 32'hFFFF_FFFF, 4'hF, slverr);
      env.read(offset, data);
      env.write(offset, 32'h5A5A_5A5A, 4'b0101, slverr);
      env.read(offset, data);
      env.write(offset, 32'h0, 4'b0000, slverr);
      env.read(offset, data);
    end
    // strobes on the control registers, and a counter cleared with no strobe at all
    env.write(RegControl, 32'h3, 4'b1110, slverr);
    env.read(RegControl, data);
    env.write(RegIrqEnable, 32'h3F, 4'b0000, slverr);
    env.read(RegIrqEnable, data);
    env.write(RegIrqEnable, 32'h2A, 4'b0001, slverr);
    env.read(RegIrqEnable, data);
    env.write(RegIrqStatus, 32'h3F, 4'b0000, slverr);
    env.write(RegFramesDone, 32'h0, 4'b0000, slverr);
    env.read(RegFramesDone, data);
    env.write(RegId, 32'hFFFF_FFFF, 4'hF, slverr);
    env.write(RegStatus, 32'hFFFF_FFFF, 4'hF, slverr);
    env.write('h014, 32'h1, 4'hF, slverr);
    env.write('h0FC, 32'h1, 4'hF, slverr);
    env.write(RegCoefBase + 6 * RegCoefVectorStride, 32'h1, 4'hF, slverr);
    env.read(RegIrqStatus, data);
  endtask

  task illegal_commits();
    cfi_cfg_t cfg;
    cfi_cfg_t bad[$];
    cfg = cfi_tb_cfg::fixed(8, 1, 64, 2, 1);
    bad.push_back(cfg);
    bad[$].ensemble = 3;
    bad.push_back(cfg);
    bad[$].ensemble = 33;
    bad.push_back(cfg);
    bad[$].order = 5;
    bad.push_back(cfg);
    bad[$].ensemble = 5;
    bad[$].order = 4;
    bad.push_back(cfg);
    bad[$].gates = 15;
    bad.push_back(cfg);
    bad[$].gates = 1025;
    bad.push_back(cfg);
    bad[$].beams = 0;
    bad.push_back(cfg);
    bad[$].beams = 17;
    bad.push_back(cfg);
    bad[$].ensemble = 32;
    bad[$].gates = 1024;
    bad[$].beams = 2;
    bad[$].line_pitch = 4096;
    bad.push_back(cfg);
    bad[$].groups = 0;
    bad.push_back(cfg);
    bad[$].kernel_axial = 0;
    bad.push_back(cfg);
    bad[$].kernel_lateral = 0;
    bad.push_back(cfg);
    bad[$].line_pitch = 4 * 64 - 16;
    foreach (bad[i]) begin
      env.program_cfg(bad[i]);
      env.commit();
      env.wait_cycles(4);
      env.check_registers();
      if (!env.model.irq_status[IrqConfig]) error($sformatf("model: case %0d legal", i));
      env.write_reg(RegIrqStatus, 32'h3F);
    end
    // the largest legal group
    cfg = cfi_tb_cfg::fixed(32, 4, 1024, 1, 255, 15, 3);
    env.program_cfg(cfg);
    env.commit();
    env.wait_cycles(4);
    env.check_registers();
  endtask

  // the edge on which an event meets its clearing write is swept; both the status bit and the counter must
  // keep the event from the same offset on, and the step must be clean
  task clear_races();
    cfi_cfg_t cfg;
    logic [31:0] data;
    bit kept_status[8];
    bit kept_counter[8];
    int step_status;
    int step_counter;
    cfg = cfi_tb_cfg::fixed(4, 1, 16, 1, 255);
    env.program_cfg(cfg);
    env.commit();
    env.write_reg(RegIrqEnable, 32'h3F);
    env.enable();
    env.send(cfi_tb_source::make(cfg, GroupCutShort, 3));
    env.wait_stream_idle();
    for (int offset = -1; offset <= 6; offset++) begin
      env.write_reg(RegIrqStatus, 32'h3F);
      env.wait_cycles(30);
      race(offset, 2'b10, $urandom, RegIrqStatus, 32'(1 << IrqDropped));
      env.wait_cycles(30);
      env.read(RegIrqStatus, data);
      kept_status[offset + 1] = data[IrqDropped];
      env.write_reg(RegGroupsDropped, 0);
      env.wait_cycles(30);
      race(offset, 2'b10, $urandom, RegGroupsDropped, 0);
      env.wait_cycles(30);
      env.read(RegGroupsDropped, data);
      kept_counter[offset + 1] = data == 1;
      if (data > 1) error($sformatf("race: GROUPS_DROPPED %0d after one drop", data));
      $display("clear race: write %0d edges after the drop, DROPPED %b, GROUPS_DROPPED %0d", offset,
               kept_status[offset + 1], data);
    end
    step_status = -1;
    step_counter = -1;
    for (int i = 0; i < 8; i++) begin
      if (kept_status[i] && step_status != -1) error("race: DROPPED kept after an offset that lost it");
      if (!kept_status[i] && step_status == -1) step_status = i;
      if (kept_counter[i] && step_counter != -1) error("race: GROUPS_DROPPED kept after an offset that lost it");
      if (!kept_counter[i] && step_counter == -1) step_counter = i;
    end
    if (step_status <= 0 || step_counter <= 0) error("race: the sweep did not cover both outcomes");
    if (step_status != step_counter)
      error($sformatf("race: DROPPED lost from offset %0d, GROUPS_DROPPED from offset %0d", step_status - 1,
                      step_counter - 1));
    env.disable_block();
    env.wait_drained();
    env.write_reg(RegIrqStatus, 32'h3F);
    env.check_registers();
  endtask

  // a counter cleared while it counts every cycle keeps the event of the clearing edge
  task counter_race();
    cfi_tb_group stray;
    logic [31:0] data;
    env.enable();
    stray = cfi_tb_source::stray(300);
    env.send(stray);
    env.wait_cycles(60);
    env.write_reg(RegBeatsDiscarded, 32'h0);
    env.read(RegBeatsDiscarded, data);
    $display("counter race: BEATS_DISCARDED read %0d right after its clear", data);
    if (data < 1 || data > 2) error($sformatf("BEATS_DISCARDED read %0d after a clear under traffic", data));
    env.wait_stream_idle();
    env.disable_block();
    env.wait_drained();
    env.check_registers();
    foreach (env.model.counters[i]) env.write_reg(RegGroupsAccepted + 4 * i, 32'hFFFF_FFFF);
    env.check_registers();
  endtask

  task body();
    check_map();
    illegal_commits();
    env.check_registers();
    clear_races();
    counter_race();
  endtask

endclass
