// start-basis window: write and read back, strobes, and refused writes to a page in use
class cfi_ecf_test_basis extends cfi_ecf_test_base;

  task write_expect(int page, int vector, int element, logic [31:0] data, bit refused, string what);
    bit slverr;
    env.write(cfi_ecf_tb_env::start_addr(page, vector, element), data, 4'hF, slverr);
    if (slverr !== refused) error($sformatf("%s: write to page %0d PSLVERR %b, expected %b", what, page, slverr, refused));
  endtask

  // A dropped block holds its start page for a fixed number of edges after the drop, and no longer. The drop
  // comes from a write clearing ENABLE and from a block start that applies a request naming the other page.
  task drop_page();
    cfi_ecf_cfg_t cfg;
    cfi_ecf_cfg_t next;
    int window;
    cfg = cfi_ecf_tb_cfg::fixed(8, 64, 4, 2, 2, 0);
    env.load_basis(0, int'(cfg.frames));
    env.load_basis(1, int'(cfg.frames), 1);
    env.write_reg(RegIrqEnable, 32'h3F);
    env.program_cfg(cfg);
    env.commit();
    env.enable();

    // ENABLE cleared on edge e, the write ends on edge e + distance
    window = cfi_ecf_model::EnableDropEdges;
    for (int distance = 2; distance <= window + 2; distance++) begin
      bit slverr;
      logic [31:0] data;
      send_block(cfg, DataClutter, FaultCutShort, 100);
      env.wait_stream_idle();
      env.disable_block();
      env.wait_cycles(distance - 2);
      env.write(cfi_ecf_tb_env::start_addr(0, 3, distance), $urandom, 4'hF, slverr);
      env.read(RegStatus, data);
      $display("drop page: write %0d edges after ENABLE cleared, PSLVERR %b", distance, slverr);
      if (slverr != (distance <= window))
        error($sformatf("drop page: write %0d edges after ENABLE cleared, PSLVERR %b", distance, slverr));
      env.enable();
    end

    // a block start on edge a drops the open block and applies the other page, the write ends on a + offset
    window = cfi_ecf_model::BeatDropEdges;
    for (int offset = 0; offset <= window + 2; offset++) begin
      cfi_ecf_tb_item item;
      cfi_ecf_tb_beat_t first;
      bit slverr;
      bit taken;
      int old_page;
      old_page = int'(cfg.start_page);
      send_block(cfg, DataClutter, FaultCutShort, 100);
      env.wait_stream_idle();
      next = cfg;
      next.start_page = ~cfg.start_page;
      env.program_cfg(next);
      env.commit();
      item = cfi_ecf_tb_source::block(int'(next.frames), int'(next.pixels));
      first = item.beats.pop_front();
      taken = 1;
      fork
        begin
          if (offset == 0) env.wait_cycles(1);
          env.in_vif.tvalid <= 1'b1;
          env.in_vif.tuser <= first.tuser;
          env.in_vif.tdata <= first.tdata;
          env.wait_cycles(1);
          if (env.in_vif.tready !== 1'b1) taken = 0;
          env.in_vif.tvalid <= 1'b0;
        end
        begin
          if (offset > 1) env.wait_cycles(offset - 1);
          env.write(cfi_ecf_tb_env::start_addr(old_page, 4, offset), $urandom, 4'hF, slverr);
        end
      join
      if (!taken) error("drop page: TREADY low for the block start");
      $display("drop page: write %0d edges after the cutting block start, PSLVERR %b", offset, slverr);
      if (slverr != (offset <= window))
        error($sformatf("drop page: write %0d edges after the cutting block start, PSLVERR %b", offset, slverr));
      env.send(item);
      env.wait_drained();
      cfg = next;
    end
  endtask

  task body();
    cfi_ecf_cfg_t cfg;
    cfi_ecf_tb_page_t words;
    logic [31:0] data;
    int refused;
    int unmapped[$];
    unmapped = '{'h014, 'h01C, 'h03C, 'h044, 'h05C, 'h090, 'h400, 'h7FC};
    if ($test$plusargs("drop_page")) begin
      drop_page();
      return;
    end
    cfg = cfi_ecf_tb_cfg::fixed(8, 256, 4, 4, 2, 0);

    // disabled: both pages written in full, then bytes by strobe, every word read back
    for (int page = 0; page < Pages; page++) begin
      cfi_ecf_tb_basis::raw(words);
      env.load_page(page, words, refused);
      if (refused != 0) error($sformatf("%0d writes refused while disabled", refused));
    end
    repeat (64) begin
      bit slverr;
      env.write(cfi_ecf_tb_env::start_addr($urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 31)), $urandom,
                4'($urandom_range(0, 15)), slverr);
      if (slverr) error("strobed start-basis write refused while disabled");
    end
    for (int page = 0; page < Pages; page++)
      for (int j = 0; j < VectorsMax; j++)
        for (int n = 0; n < FramesMax; n++) env.read(cfi_ecf_tb_env::start_addr(page, j, n), data);

    // unmapped addresses: an error response, reads return zero
    foreach (unmapped[i]) begin
      bit slverr;
      env.write(unmapped[i], $urandom, 4'hF, slverr);
      if (slverr !== 1'b1) error($sformatf("write to unmapped %03h: PSLVERR %b", unmapped[i], slverr));
      env.apb.access(1'b0, unmapped[i], '0, '0, data, slverr);
      if (slverr !== 1'b1 || data !== '0)
        error($sformatf("read of unmapped %03h: PSLVERR %b data %08h", unmapped[i], slverr, data));
    end

    // the active page while enabled
    env.load_basis(0, int'(cfg.frames));
    env.load_basis(1, int'(cfg.frames), 1);
    env.write_reg(RegIrqEnable, 32'h3F);
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    write_expect(0, 1, 3, $urandom, 1, "active page");
    env.read(cfi_ecf_tb_env::start_addr(0, 1, 3), data);
    write_expect(1, 1, 3, $urandom, 0, "free page");
    expect_irq(IrqBasis, 1, "active page");
    env.write_reg(RegIrqStatus, 32'h3F);
    env.load_basis(1, int'(cfg.frames), 1);

    // a block in flight on page 0 after a request moved the active set to page 1
    send_blocks(cfg, 1);
    wait_blocks_complete(1);
    cfg.start_page = 1'b1;
    env.program_cfg(cfg);
    env.commit();
    write_expect(1, 0, 0, $urandom, 1, "page of a pending request");
    send_blocks(cfg, 1);
    wait_position(4);
    write_expect(0, 2, 5, $urandom, 1, "page of a block in flight");
    env.wait_drained();

    // a write meeting the block start that captures its page
    cfg.start_page = 1'b0;
    env.program_cfg(cfg);
    env.commit();
    env.wait_cycles(4);
    env.coverage.sample_race(7);
    race_block_start(cfg, 0, cfi_ecf_tb_env::start_addr(0, 0, 1), $urandom);
    env.wait_drained();

    // both pages free once disabled and drained
    env.disable_block();
    env.wait_drained();
    write_expect(0, 7, 31, $urandom, 0, "page 0 after the stop");
    write_expect(1, 7, 31, $urandom, 0, "page 1 after the stop");
  endtask

endclass
