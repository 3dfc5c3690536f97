// a group cut short with nothing behind it, ended by clearing ENABLE
class cfi_test_abort extends cfi_test_base;

  // an abort of a partial group, then a commit that lowers E while disabled
  task abort_lower_e();
    cfi_cfg_t cfg_a;
    cfi_cfg_t cfg_b;
    cfg_a = cfi_tb_cfg::fixed(arg("ens_a", 7), arg("order_a", 3), 64, 2, 2, 3, 2);
    cfg_b = cfi_tb_cfg::fixed(arg("ens_b", 6), arg("order_b", 4), 64, 2, 1, 3, 2, 1);
    cfg_b.grid_base = 64'h0080_0000;
    env.load_polynomial(1, int'(cfg_b.ensemble), int'(cfg_b.order));
    env.setup(cfg_a);
    send_group(cfg_a, GroupCutShort, arg("cut", 300));
    env.wait_stream_idle();
    env.wait_cycles(100);
    env.disable_block();
    env.wait_drained();
    env.program_cfg(cfg_b);
    env.commit();
    env.enable();
    send_groups(cfg_b, 2);
    env.disable_block_when_idle();
    env.wait_drained();
    expect_records(2 * 2 * 64);
  endtask

  task body();
    cfi_cfg_t cfg_a;
    cfi_cfg_t cfg_b;
    logic [31:0] status;
    int size;
    if ($test$plusargs("lower_e")) begin
      abort_lower_e();
      return;
    end
    cfg_a = cfi_tb_cfg::fixed(4, 1, 64, 4, 4, 3, 3);
    cfg_b = cfi_tb_cfg::fixed(4, 0, 32, 4, 2, 1, 2);
    cfg_b.grid_base = 64'h0040_0000;
    size = 4 * 64 * 4;
    env.load_polynomial(0, 4, 1);
    env.load_polynomial(1, 4, 0);
    cfg_b.page = 1;
    env.setup(cfg_a);

    // slot 0 whole, slot 1 stops mid-firing
    send_group(cfg_a);
    send_group(cfg_a, GroupCutShort, size / 2 + 37);
    env.wait_stream_idle();
    env.wait_cycles(2000);
    env.read(RegStatus, status);
    if (!status[StatusFrameBit]) error("frame not open while the cut-short group waits");

    // a commit pending when the abort lands applies at once
    env.program_cfg(cfg_b);
    env.commit();
    env.disable_block();
    env.wait_drained();
    if (env.model.frames_aborted != 1) error("the abort did not close the frame");
    expect_records(4 * 64);

    // restart at slot 0 with the new set
    env.enable();
    send_groups(cfg_b, 4);
    env.wait_drained();
    expect_records(4 * 64 + 4 * 4 * 32);

    // abort between slots and with no frame open
    send_group(cfg_b);
    env.wait_stream_idle();
    env.wait_cycles(200);
    env.disable_block();
    env.wait_drained();
    env.enable();
    send_groups(cfg_b, 2);
    env.wait_drained();
    env.disable_block();
    env.wait_drained();
    if (env.model.frames_aborted != 2) error($sformatf("%0d aborted frames, 2 expected", env.model.frames_aborted));

    // behind a held memory, single-beat groups fill the descriptor queue with dropped-slot tokens, so the abort
    // has to wait for room, and ENABLE is set again at once
    cfg_b.gates = 256;
    cfg_b.beams = 8;
    cfg_b.groups = 8;
    cfg_b.line_pitch = 1024;
    env.program_cfg(cfg_b);
    env.commit();
    env.memory.stall = 1;
    env.enable();
    send_groups(cfg_b, 1);
    begin
      cfi_tb_group starts;
      int held;
      starts = new();
      repeat (200) starts.beats.push_back('{tuser: 2'b10, tdata: $urandom});
      env.send(starts);
      held = 0;
      while (held < 300) begin
        env.wait_cycles(1);
        if (env.axis_vif.tvalid === 1'b1 && env.axis_vif.tready === 1'b0) held++;
        else held = 0;
      end
    end
    $display("abort: input held at frame %0d slot %0d, group open %b", env.model.frame.index, env.model.slot,
             env.model.in_group);
    if (!env.model.frame_open || !env.model.in_group) error("the input did not stall inside an open group");
    env.disable_block();
    env.enable();
    env.wait_cycles(200);
    env.memory.stall = 0;
    env.disable_block_when_idle();
    env.wait_drained();
    if (env.model.frames_aborted < 3) error("no frame was aborted behind the held memory");
  endtask

endclass
