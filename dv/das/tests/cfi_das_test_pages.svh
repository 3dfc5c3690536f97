// geometry page writes against firings in flight, the active and the pending set, and the windows themselves
class cfi_das_test_pages extends cfi_das_test_base;

  // one write to every window of a page; returns how many were refused
  task touch_page(int page, output int refused);
    bit slverr;
    refused = 0;
    env.write(cfi_das_tb_env::position_addr(page, $urandom_range(0, 63), $urandom_range(0, 2)), $urandom, 4'hF,
              slverr);
    refused += slverr;
    env.write(cfi_das_tb_env::window_addr(page, $urandom_range(0, 32)), $urandom, 4'hF, slverr);
    refused += slverr;
    env.write_reg(RegLinePage, 32'(page));
    env.write(cfi_das_tb_env::line_addr(500, $urandom_range(0, 11)), $urandom, 4'hF, slverr);
    refused += slverr;
  endtask

  task expect_page(int page, bit held, string what);
    int refused;
    touch_page(page, refused);
    if (held && refused != 3) error($sformatf("%s: %0d of 3 writes to page %0d refused, all expected", what, refused,
                                              page));
    if (!held && refused != 0) error($sformatf("%s: %0d writes to page %0d refused, none expected", what, refused,
                                               page));
  endtask

  // page 0 held by the active set, a pending set and firings in flight, free from the edge after the last
  // sample of the last firing holding it
  task held();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    longint accepted_edge;
    longint last_take;
    int refused;
    bit slverr;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 4, 32, 0);
    second_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16, 1);
    load(first_set);
    load(second_set, GeometryConvex);
    env.start_with(first_set);
    expect_page(0, 1, "active set on page 0");
    expect_irq(IrqPage, 1, "refused page write");
    expect_page(1, 0, "page 1 unused");
    expect_status(StatusPageLsb, 1, "page 0 in use");
    expect_status(StatusPageLsb + 1, 0, "page 1 free");

    // firings on page 0 with the output held, and a request for page 1
    env.sink.hold = 1;
    send_firings(first_set, 2);
    env.wait_stream_idle();
    env.program_cfg(second_set);
    env.commit();
    expect_page(1, 1, "pending set on page 1");
    send_firings(second_set, 1);
    env.wait_stream_idle();
    expect_page(0, 1, "firings on page 0 in flight");

    // release the output and write page 0 until a write is taken
    env.sink.hold = 0;
    refused = 0;
    forever begin
      env.write(cfi_das_tb_env::window_addr(0, 5), 32'h8000, 4'hF, slverr);
      if (!slverr) break;
      refused++;
      if (refused > 10000) begin
        error("held: page 0 never freed");
        break;
      end
    end
    env.wait_cycles(1);
    accepted_edge = env.last_access_cycle;
    while (env.done_cycles.size() < 2) env.wait_cycles(1);
    last_take = env.done_cycles[1];
    $display("pages: page 0 write taken on edge %0d, the last page-0 sample left on edge %0d, %0d writes refused",
             accepted_edge, last_take, refused);
    if (accepted_edge <= last_take)
      error($sformatf("held: page 0 write taken on edge %0d, before the last sample on edge %0d", accepted_edge,
                      last_take));
    if (accepted_edge > last_take + 2)
      error($sformatf("held: page 0 write refused up to edge %0d, free from edge %0d", accepted_edge, last_take + 1));
    env.wait_drained();
    env.write_reg(RegIrqStatus, 32'h3F);
  endtask

  // A firing on page 0 cut short by a start on page 1. The drop edge and the next still hold page 0.
  task drop();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    bit slverr;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16, 0);
    second_set = cfi_das_tb_cfg::fixed(4, 64, 2, 16, 1);
    load(first_set);
    load(second_set, GeometrySteered, 7);
    env.start_with(first_set);
    // offsets 4 and 5 repeat 1 and 2 with a cutting start that is itself dropped for its first line
    for (int step = 0; step <= 5; step++) begin
      int offset;
      int first;
      offset = step < 4 ? step : step - 3;
      first = step < 4 ? 7 : LineEntries - 1;
      env.program_cfg(first_set);
      env.commit();
      env.send_firing(first_set, 0, DataRandom, 1'b0, cfi_das_tb_cfg::beats(first_set) / 2);
      env.wait_stream_idle();
      env.program_cfg(second_set);
      env.commit();
      env.coverage.sample_race(RacePageAtDrop);
      race_firing_start(second_set, first, offset, cfi_das_tb_env::window_addr(0, offset), 32'h1_0000, slverr);
      if (slverr !== (offset < 2))
        error($sformatf("drop: page 0 write %0d edges after the drop by a start on line %0d: PSLVERR %b, %b expected",
                        offset, first, slverr, offset < 2));
      env.wait_drained();
    end

    // ENABLE cleared with a firing open on page 0: dropped on the next edge, held one edge more
    env.program_cfg(first_set);
    env.commit();
    env.send_firing(first_set, 0, DataRandom, 1'b0, cfi_das_tb_cfg::beats(first_set) / 2);
    env.wait_stream_idle();
    env.disable_block();
    env.write(cfi_das_tb_env::window_addr(0, 9), 32'h1_0000, 4'hF, slverr);
    if (slverr !== 1'b1) error("drop: page write two edges after clearing ENABLE taken, the dropped firing holds it");
    env.write(cfi_das_tb_env::window_addr(0, 9), 32'h1_0000, 4'hF, slverr);
    if (slverr !== 1'b0) error("drop: page write four edges after clearing ENABLE refused");
    env.enable();
    send_firings(first_set, 1);
  endtask

  // The windows: strobes, read back against the testbench's own image, two wait states on the line table,
  // unmapped words.
  task windows();
    cfi_das_cfg_t cfg;
    logic [31:0] image[int];
    logic [31:0] data;
    int addresses[$];
    bit slverr;
    cfg = cfi_das_tb_cfg::fixed(8, 64, 2, 16, 0);
    setup(cfg);
    send_firings(cfg, 1);
    for (int page = 0; page < 2; page++) begin
      env.write_reg(RegLinePage, 32'(page));
      for (int n = 0; n < 24; n++) begin
        int addr;
        int kind;
        logic [31:0] value;
        logic [3:0] strobes;
        kind = $urandom_range(0, 2);
        if (kind == 0) addr = cfi_das_tb_env::position_addr(page, $urandom_range(0, 63), $urandom_range(0, 2));
        else if (kind == 1) addr = cfi_das_tb_env::window_addr(page, $urandom_range(0, 32));
        else addr = cfi_das_tb_env::line_addr($urandom_range(0, 511), $urandom_range(0, 11));

        // a fresh word of page 1 is written whole before its strobes are tried
        if (page == 1 && !image.exists(addr)) begin
          value = $urandom;
          env.write(addr, value, 4'hF, slverr);
          image[addr] = value;
          addresses.push_back(addr);
        end
        value = $urandom;
        strobes = 4'($urandom_range(1, 15));
        env.write(addr, value, strobes, slverr);
        if (env.apb.last_waits != (kind == 2 ? 2 : 0))
          error($sformatf("windows: write of %04h with %0d wait states", addr, env.apb.last_waits));
        if (slverr !== (page == 0)) error($sformatf("windows: write of %04h on page %0d PSLVERR %b", addr, page,
                                                    slverr));
        if (page == 1) for (int b = 0; b < 4; b++) if (strobes[b]) image[addr][8*b+:8] = value[8*b+:8];
      end
    end
    env.write_reg(RegLinePage, 32'd1);
    foreach (addresses[i]) begin
      logic [31:0] expected;
      logic [31:0] width_mask;
      int addr;
      addr = addresses[i];
      env.read(addr, data);
      width_mask = addr >= int'(RegLineBase) ? 32'hFFFF_FFFF : addr >= int'(RegWindowBase) ? 32'h1_FFFF :
          32'h0FFF_FFFF;
      if (addr >= int'(RegLineBase) && (addr & 32'h3C) >> 2 inside {FieldX0, FieldZ0, FieldT0, FieldA0, FieldR0})
        width_mask = 32'h0FFF_FFFF;
      expected = image[addr] & width_mask;
      // reserved bits read as zero
      if (data !== expected)
        error($sformatf("windows: %04h reads %08h, %08h written (bits %08h)", addr, data, image[addr], width_mask));
    end

    // unmapped words of the windows, with the line table's wait states
    addresses = '{cfi_das_tb_env::position_addr(1, 3, 3), cfi_das_tb_env::window_addr(1, 33),
                  cfi_das_tb_env::window_addr(1, 63), cfi_das_tb_env::line_addr(3, 12),
                  cfi_das_tb_env::line_addr(511, 15)};
    foreach (addresses[i]) begin
      env.write(addresses[i], $urandom, 4'hF, slverr);
      if (slverr !== 1'b1) error($sformatf("windows: write of unmapped %04h without PSLVERR", addresses[i]));
      env.read(addresses[i], data);
      if (addresses[i] >= int'(RegLineBase) && env.apb.last_waits != 2)
        error($sformatf("windows: read of unmapped %04h with %0d wait states", addresses[i], env.apb.last_waits));
    end

    // reads of the page in use complete while firings fetch from it
    env.write_reg(RegLinePage, 32'd0);
    send_firings(cfg, 2);
    env.coverage.sample_race(RaceLineDuringFetch);
    for (int n = 0; n < 40; n++) env.read(cfi_das_tb_env::line_addr(n % 2, n % 12), data);
  endtask

  // Page writes on the edge of a firing start that captures the page, and on the edge that takes the last
  // sample of the last firing holding it, are refused; the edge after the last sample is free.
  task edges();
    cfi_das_cfg_t first_set;
    cfi_das_cfg_t second_set;
    bit slverr;
    int total;
    first_set = cfi_das_tb_cfg::fixed(8, 64, 2, 16, 0);
    second_set = cfi_das_tb_cfg::fixed(4, 64, 1, 24, 1);
    load(first_set);
    load(second_set, GeometryPhased, 3);
    env.start_with(first_set);
    send_firings(first_set, 1);
    env.wait_drained();

    // a request for page 1 pending, and a page 1 write on the edge of the start that applies it
    env.program_cfg(second_set);
    env.commit();
    env.coverage.sample_race(RacePageAtCapture);
    race_firing_start(second_set, 3, 0, cfi_das_tb_env::window_addr(1, 7), 32'h1_0000, slverr);
    if (slverr !== 1'b1) error("edges: page write on the edge of the start capturing its page taken");
    env.wait_drained();

    // one firing on page 1 left to drain sample by sample, then back to page 0
    env.sink.manual = 1;
    env.out_vif.tready <= 1'b0;
    send_firings(second_set, 1, 3);
    env.wait_stream_idle();
    env.program_cfg(first_set);
    env.commit();
    send_firings(first_set, 1);
    env.wait_stream_idle();
    total = cfi_das_tb_cfg::outputs(second_set);
    env.wait_cycles(1);
    while (!(env.out_vif.tvalid === 1'b1 && env.scoreboard.position == total - 1 &&
             env.scoreboard.firings_seen == 2)) begin
      env.out_vif.tready <= 1'b1;
      env.wait_cycles(1);
      env.out_vif.tready <= 1'b0;
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
    env.coverage.sample_race(RacePageAtLastOutput);
    fork
      env.write(cfi_das_tb_env::window_addr(1, 8), 32'h1_0000, 4'hF, slverr);
      begin
        env.wait_cycles(1);
        env.out_vif.tready <= 1'b1;
        env.wait_cycles(1);
        env.out_vif.tready <= 1'b0;
      end
    join
    if (slverr !== 1'b1) error("edges: page write on the edge of the last sample of its firing taken");
    env.write(cfi_das_tb_env::window_addr(1, 8), 32'h1_0000, 4'hF, slverr);
    if (slverr !== 1'b0) error("edges: page write two edges after the last sample of its firing refused");
    env.out_vif.tready <= 1'b1;
    env.sink.manual = 0;
    env.wait_drained();
  endtask

  task body();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "held";
    env.sink.ready_percent = arg("ready", 100);
    case (name)
      "held": held();
      "drop": drop();
      "windows": windows();
      "edges": edges();
      default: error($sformatf("pages: no case %s", name));
    endcase
  endtask

endclass
