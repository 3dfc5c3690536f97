// coefficient writes against page holds
class cfi_test_coef extends cfi_test_base;

  task expect_write(int page, bit refused, string label);
    bit slverr;
    env.write(env.coef_addr(page, 0, 0), 32'h0012_3456, 4'hF, slverr);
    if (slverr != refused)
      error($sformatf("coefficient write to page %0d %s: PSLVERR %b, expected %b", page, label, slverr, refused));
  endtask

  // the model must judge the write on its own, not take the design's PSLVERR
  task expect_decided(int page, bit refused, string label);
    int undecided;
    undecided = env.model.coef_undecided;
    expect_write(page, refused, label);
    if (env.model.coef_undecided != undecided)
      error($sformatf("coefficient write to page %0d %s: the model could not decide the page use", page, label));
  endtask

  task wait_accepted(longint count);
    while (env.model.counters[CountAccepted] < count) env.wait_cycles(1);
  endtask

  task wait_input_stalled(int cycles);
    int quiet;
    quiet = 0;
    while (quiet < cycles) begin
      env.wait_cycles(1);
      if (env.axis_vif.tvalid === 1'b1 && env.axis_vif.tready === 1'b0) quiet++;
      else quiet = 0;
    end
  endtask

  task body();
    cfi_cfg_t cfg;
    cfg = cfi_tb_cfg::fixed(8, 2, 128, 4, 1, 1, 1);
    env.load_polynomial(1, 8, 2);
    env.setup(cfg);

    // page 0 active, page 1 free
    expect_write(0, 1, "active while enabled");
    expect_write(1, 0, "free while enabled");
    env.load_polynomial(1, 8, 2);

    // groups held in the corner turn behind a stalled memory
    env.memory.stall = 1;
    send_groups(cfg, 4);
    wait_input_stalled(3000);
    expect_write(0, 1, "held with ENABLE set");
    env.disable_block();
    env.stream.flush();
    env.wait_cycles(20);
    expect_write(0, 1, "held with ENABLE clear");
    begin
      logic [31:0] status;
      env.read(RegStatus, status);
      if (status[3] !== 1'b1 || status[4] !== 1'b0)
        error($sformatf("STATUS %08h while page 0 is held with ENABLE clear", status));
    end
    env.memory.stall = 0;
    env.wait_drained();
    expect_write(0, 0, "free after the drain");
    env.load_polynomial(0, 8, 2);

    // reload after a dropped group
    env.enable();
    send_group(cfg, GroupEarlyFiring, 3);
    send_group(cfg);
    env.wait_drained();
    env.disable_block();
    env.wait_drained();
    expect_write(0, 0, "after a dropped group");
    env.load_polynomial(0, 8, 2);

    // reload after an abort
    env.enable();
    send_group(cfg, GroupCutShort, 999);
    env.wait_stream_idle();
    env.wait_cycles(100);
    env.disable_block();
    env.wait_drained();
    expect_write(0, 0, "after an abort");
    env.load_polynomial(0, 8, 2);

    // a new basis on the same page shows in the records
    begin
      cfi_basis_t coef;
      int refused;
      cfi_basis::random_orthonormal(8, 2, coef);
      env.load_basis(0, coef, refused);
      if (refused != 0) error("random basis refused");
    end
    env.enable();
    send_groups(cfg, 2);
    env.wait_drained();

    // byte strobes: the low and top bytes of every used coefficient rewritten, a zero strobe ignored
    env.disable_block();
    env.wait_drained();
    for (int k = 0; k <= 2; k++)
      for (int n = 0; n < 8; n++) begin
        bit slverr;
        env.write(env.coef_addr(0, k, n), $urandom, 4'b1001, slverr);
        env.write(env.coef_addr(0, k, n), $urandom, 4'b0000, slverr);
        if (slverr) error("coefficient write refused on a free page");
      end
    env.enable();
    send_groups(cfg, 2);
    env.wait_drained();

    // the page named by a pending commit is in use while ENABLE is set
    begin
      logic [31:0] filter;
      env.read(RegFilter, filter);
      env.write_reg(RegFilter, filter | (32'd1 << FilterPageBit));
      env.commit();
      env.wait_cycles(4);
      expect_write(1, 1, "named by a pending commit");
      env.write_reg(RegFilter, filter);
      env.disable_block();
      env.wait_cycles(4);
      expect_write(1, 0, "once the pending commit applied with page 0");
      env.load_polynomial(1, 8, 2);
    end

    // pages certainly in use and certainly free, with ENABLE set and clear
    env.wait_drained();
    env.enable();
    send_groups(cfg, 1);
    wait_model(env.model.frames_opened, 0, 16);
    expect_decided(0, 1, "captured by a group while enabled");
    expect_decided(1, 0, "never captured while enabled");
    wait_accepted(env.model.counters[CountAccepted] + 1);
    env.disable_block();
    expect_decided(0, 1, "read by the filter just after the group's last beat, ENABLE clear");
    expect_decided(1, 0, "never captured, ENABLE clear");
    env.wait_drained();
    expect_decided(0, 0, "drained, ENABLE clear");
    env.load_polynomial(0, 8, 2);

    // page 0 is free once a record of a later frame on page 1 is written, while groups still stream
    begin
      logic [31:0] filter;
      longint frame_end;
      env.enable();
      send_groups(cfg, 1);
      env.read(RegFilter, filter);
      env.write_reg(RegFilter, filter | (32'd1 << FilterPageBit));
      env.commit();
      send_groups(cfg, 3);
      while (env.model.page_frame_end[0] < 0 || env.model.frame.cfg.page != 1'b1) env.wait_cycles(1);
      frame_end = env.model.page_frame_end[0];
      while (env.scoreboard.records_observed <= frame_end) env.wait_cycles(1);
      if (env.stream.idle()) error("page switch case: the input went idle before the write");
      expect_decided(0, 0, "left behind by a later frame on page 1, ENABLE set");
      expect_decided(1, 1, "active on page 1, ENABLE set");
      env.wait_drained();
      env.disable_block();
      env.write_reg(RegFilter, filter);
      env.commit();
      env.wait_drained();
      env.load_polynomial(0, 8, 2);
    end

    expect_records(7 * 4 * 128);
  endtask

endclass
