// commit pending at a zero-length frame boundary
class cfi_test_commit_boundary extends cfi_test_base;

  task body();
    cfi_cfg_t cfg_a;
    cfi_cfg_t cfg_b;
    int groups;
    bit cut;
    int size;
    groups = arg("groups", 2);
    cut = $test$plusargs("cut");
    cfg_a = cfi_tb_cfg::fixed(4, 1, 64, 8, groups, 3, 3);
    cfg_b = cfi_tb_cfg::fixed(4, 1, 32, 16, groups, 3, 2);
    cfg_b.grid_base = 64'h0020_0000;
    size = 4 * 64 * 8;
    env.setup(cfg_a);

    // frame 0 in the old layout, its last slot cut short if asked, then two frames in the new one
    for (int slot = 0; slot < groups; slot++)
      if (cut && slot == groups - 1) send_group(cfg_a, GroupCutShort, size / 2);
      else send_group(cfg_a);
    send_groups(cfg_b, 2 * groups);

    wait_model(0, groups - 1, 16);
    env.program_cfg(cfg_b);
    env.commit();
    if (env.model.frames_opened != 1) error("commit was not written inside frame 0");

    // back to the old layout at the next boundary
    wait_model(1, groups - 1, 16);
    env.program_cfg(cfg_a);
    env.commit();
    if (env.model.frames_opened != 2) error("second commit was not written inside frame 1");
    send_groups(cfg_a, groups);

    env.wait_stream_idle();
    $display("throughput: %s to %s stalls=%0d", cfg_label(cfg_a), cfg_label(cfg_b), env.stream.stalls);
    env.wait_drained();
    if (env.model.frames_closed != 4) error($sformatf("%0d frames closed, 4 expected", env.model.frames_closed));
    expect_records(longint'(4 * groups - cut) * 512);
  endtask

endclass

// commits that change E, Kl or G under full input, stall measured against the bound
class cfi_test_commit_stall extends cfi_test_base;

  task body();
    cfi_cfg_t cfg_a;
    cfi_cfg_t cfg_b;
    longint bound;
    longint size_a;
    longint size_b;
    int count;
    cfg_a = cfi_tb_cfg::fixed(arg("ens_a", 32), arg("order_a", 1), arg("gates_a", 1024), arg("beams_a", 1),
                              1, arg("ka_a", 1), arg("kl_a", 1));
    cfg_b = cfi_tb_cfg::fixed(arg("ens_b", 4), arg("order_b", 1), arg("gates_b", 1024), arg("beams_b", 8),
                              1, arg("ka_b", 1), arg("kl_b", 1));
    cfg_b.page = 1;
    cfg_b.grid_base = 64'h0100_0000;
    count = arg("count", 2);
    size_a = longint'(cfg_a.ensemble) * cfg_a.gates * cfg_a.beams;
    size_b = longint'(cfg_b.ensemble) * cfg_b.gates * cfg_b.beams;
    env.load_polynomial(1, int'(cfg_b.ensemble), int'(cfg_b.order));
    env.setup(cfg_a);
    send_groups(cfg_a, count);
    send_groups(cfg_b, count);
    wait_model(count - 1, 0, 64);
    env.program_cfg(cfg_b);
    env.commit();
    env.wait_stream_idle();

    bound = 0;
    if (size_b < size_a) bound += size_a - size_b;
    // allowed stall, from the throughput tables of the interface, wall filter and spatial averaging chapters
    if (cfg_b.ensemble < cfg_a.ensemble) bound += longint'(cfg_a.ensemble) + 6;
    if (cfg_b.gates < cfg_a.gates) bound += 2 * longint'(cfg_a.gates) + longint'(cfg_b.gates) + 128;
    check_stalls($sformatf("%s to %s Kl %0d to %0d", cfg_label(cfg_a), cfg_label(cfg_b), cfg_a.kernel_lateral,
                           cfg_b.kernel_lateral), bound);
    env.wait_drained();
    expect_records(longint'(count) * (longint'(cfg_a.gates) * cfg_a.beams + longint'(cfg_b.gates) * cfg_b.beams));
  endtask

endclass

// a commit landing while the previous frame still drains through a slow memory
class cfi_test_reconfig_drain extends cfi_test_base;

  task body();
    cfi_cfg_t cfg_a;
    cfi_cfg_t cfg_b;
    cfg_a = cfi_tb_cfg::fixed(8, 2, 64, 4, 2, 5, 3);
    cfg_b = cfi_tb_cfg::fixed(6, 1, 48, 3, 1, 2, 2);
    cfg_b.power_thresh = 300;
    cfg_b.grid_base = 64'h0003_0FC0;
    cfg_b.line_pitch = 4096 + 64;
    env.memory.aw_ready_percent = 30;
    env.memory.w_ready_percent = 30;
    env.memory.b_delay_max = 40;
    env.setup(cfg_a);
    send_groups(cfg_a, 2);
    env.wait_stream_idle();
    if (env.model.frames_closed != 1) error("frame 0 not closed at the input");

    // the old frame is still being written
    env.program_cfg(cfg_b);
    env.commit();
    if (env.scoreboard.model.records.size() == 0) error("frame 0 already written, the case was not reached");
    send_groups(cfg_b, 3);
    env.wait_drained();
    expect_records(2 * 4 * 64 + 3 * 3 * 48);
  endtask

endclass

// a shadow write or a COMMIT write meeting the group start that opens slot 0, swept over the edges around it
class cfi_test_commit_race extends cfi_test_base;

  task frame_at(cfi_cfg_t cfg, int offset, int addr, logic [31:0] data);
    cfi_tb_group group;
    cfi_tb_group rest;
    group = cfi_tb_source::make(cfg);
    rest = new();
    for (int i = 1; i < group.beats.size(); i++) rest.beats.push_back(group.beats[i]);
    race(offset, group.beats[0].tuser, group.beats[0].tdata, addr, data);
    env.send(rest);
    env.wait_stream_idle();
    env.wait_cycles(20);
    $display("commit race: offset %0d, frame %0d took base %0h, commit %s", offset, env.model.frame.index,
             env.model.frame.cfg.grid_base, env.model.pending ? "still pending" : "not pending");
  endtask

  task body();
    cfi_cfg_t cfg;
    int bases[$];
    cfg = cfi_tb_cfg::fixed(4, 1, 16, 1, 1);
    env.setup(cfg);
    for (int offset = -2; offset <= 3; offset++) begin
      // a pending request, then a shadow write at the offset
      env.write_reg(RegGridBaseLo, 32'h0001_0000 * (offset + 3));
      env.commit();
      env.wait_cycles(6);
      frame_at(cfg, offset, RegGridBaseLo, 32'h0100_0000 + 32'h0001_0000 * (offset + 3));
      bases.push_back(int'(env.model.frame.cfg.grid_base));

      // a second COMMIT write at the offset
      env.write_reg(RegGridBaseLo, 32'h0200_0000 + 32'h0001_0000 * (offset + 3));
      env.commit();
      env.wait_cycles(6);
      env.write_reg(RegGridBaseLo, 32'h0300_0000 + 32'h0001_0000 * (offset + 3));
      env.wait_cycles(6);
      frame_at(cfg, offset, RegControl, 32'h3);
      bases.push_back(int'(env.model.frame.cfg.grid_base));

      // one more frame takes whatever is still pending
      send_group(cfg);
      env.wait_drained();
    end

    // ENABLE and COMMIT in one write wait for the first group start
    env.disable_block();
    env.write_reg(RegGridBaseLo, 32'h0400_0000);
    env.set_control(1'b1, 1'b1);
    env.wait_cycles(20);
    if (!env.model.pending) error("model: ENABLE with COMMIT applied before a group start");
    send_group(cfg);
    env.wait_drained();
    if (env.model.frame.cfg.grid_base != 64'h0400_0000) error("model: the first frame did not take the commit");
    expect_records(19 * 16);
  endtask

endclass
