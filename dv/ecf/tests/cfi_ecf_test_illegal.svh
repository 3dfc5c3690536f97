// illegal sets committed among legal commits under random traffic, each refused with the active set kept
class cfi_ecf_test_illegal extends cfi_ecf_test_random;

  localparam int Kinds = 15;

  // how the illegal request meets the block
  localparam int MeetInBlock = 0;
  localparam int MeetDisabled = 1;
  localparam int MeetEnableCommit = 2;
  localparam int MeetShadowAfter = 3;
  localparam int Meets = 4;

  cfi_ecf_cfg_t cfg;
  int page;
  int refused;
  int applied;
  int kinds_seen[Kinds];
  int meets_seen[Meets];
  bit stop_bus_noise;
  std::semaphore noise_turn;

  static function string kind_name(int kind);
    case (kind)
      0: return "N below 8";
      1: return "N above 32";
      2: return "P below 64";
      3: return "P above 2,048";
      4: return "P*N above 16,384";
      5: return "K below 2";
      6: return "K above 8";
      7: return "K above N - 2";
      8: return "I of 0";
      9: return "I above 16";
      10: return "fixed k above K - 2";
      11: return "k above K - 2 in adaptive mode";
      12: return "k_max above K - 2";
      13: return "k_min above K - 2";
      default: return "k_min above k_max";
    endcase
  endfunction

  static function string meet_name(int meet);
    case (meet)
      MeetInBlock: return "under a block";
      MeetDisabled: return "while disabled";
      MeetEnableCommit: return "with ENABLE and COMMIT in one write";
      default: return "by a shadow write behind a legal request";
    endcase
  endfunction

  static function int min_of(int a, int b);
    return a < b ? a : b;
  endfunction

  // a legal set broken by one rule of the register map; the rest is kept legal where the rule allows
  static function cfi_ecf_cfg_t make_illegal(cfi_ecf_cfg_t base, int kind);
    cfi_ecf_cfg_t bad;
    int frames;
    int vectors;
    bad = base;
    case (kind)
      0: bad.frames = FramesW'($urandom_range(0, 7));
      1: bad.frames = FramesW'($urandom_range(33, 63));
      2: bad.pixels = PixelsW'($urandom_range(0, 63));
      3: bad.pixels = PixelsW'($urandom_range(2049, 4095));
      4: begin
        frames = $urandom_range(int'(base.vectors) + 2 > 9 ? int'(base.vectors) + 2 : 9, 32);
        bad.frames = FramesW'(frames);
        bad.pixels = PixelsW'($urandom_range(16384 / frames + 1, 2048));
      end
      5: bad.vectors = VectorsW'($urandom_range(0, 1));
      6: begin
        vectors = $urandom_range(9, 15);
        frames = $urandom_range(vectors + 2, 32);
        bad.vectors = VectorsW'(vectors);
        bad.frames = FramesW'(frames);
        bad.pixels = PixelsW'(min_of(int'(base.pixels), 16384 / frames));
      end
      7: begin
        frames = $urandom_range(8, 9);
        vectors = $urandom_range(frames - 1, 8);
        bad.frames = FramesW'(frames);
        bad.vectors = VectorsW'(vectors);
        bad.pixels = PixelsW'(min_of(int'(base.pixels), 16384 / frames));
        bad.rank = RankW'(min_of(int'(base.rank), vectors - 2));
        bad.rank_min = RankW'(min_of(int'(base.rank_min), vectors - 2));
        bad.rank_max = RankW'(min_of(int'(base.rank_max), vectors - 2));
      end
      8: bad.iters = '0;
      9: bad.iters = ItersW'($urandom_range(17, 31));
      10: begin
        bad.rank_mode = RankFixed;
        bad.rank = RankW'($urandom_range(int'(base.vectors) - 1, 15));
      end
      11: begin
        bad.rank_mode = RankAdaptive;
        bad.rank = RankW'($urandom_range(int'(base.vectors) - 1, 15));
      end
      12: begin
        bad.rank_mode = cfi_ecf_rank_mode_e'($urandom_range(0, 1));
        bad.rank_max = RankW'($urandom_range(int'(base.vectors) - 1, 15));
      end
      13: begin
        bad.rank_mode = cfi_ecf_rank_mode_e'($urandom_range(0, 1));
        bad.rank_min = RankW'($urandom_range(int'(base.vectors) - 1, 15));
        bad.rank_max = bad.rank_min;
      end
      default: begin
        if (base.vectors < 3) bad.vectors = 4'd3;
        bad.rank_mode = cfi_ecf_rank_mode_e'($urandom_range(0, 1));
        bad.rank_max = RankW'($urandom_range(0, int'(bad.vectors) - 3));
        bad.rank_min = RankW'($urandom_range(int'(bad.rank_max) + 1, int'(bad.vectors) - 2));
        bad.rank = RankW'(min_of(int'(bad.rank), int'(bad.vectors) - 2));
      end
    endcase
    return bad;
  endfunction

  // reads and writes beside the commits, with no W1C and no counter clear
  task bus_noise();
    int reads[$];
    reads = '{RegId, RegStatus, RegIrqEnable, RegFrames, RegPixels, RegSubspace, RegRank, RegLastBlock, RegRitzBase,
              RegBlocksDone, RegBlocksDropped, RegStrayBeats, RegSaturated};
    while (!stop_bus_noise) begin
      logic [31:0] data;
      env.wait_cycles($urandom_range(60, 1200));
      if (stop_bus_noise) break;
      noise_turn.get();
      if ($urandom_range(0, 3) == 0)
        env.read(cfi_ecf_tb_env::start_addr($urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 31)), data);
      else env.read(reads[$urandom_range(0, reads.size() - 1)], data);
      noise_turn.put();
    end
  endtask

  // shadow writes of a set, each checked for PSLVERR
  task program_checked(cfi_ecf_cfg_t value);
    int offsets[$];
    logic [31:0] data[$];
    cfi_ecf_tb_cfg::image(value, offsets, data);
    foreach (offsets[i]) write_checked(offsets[i], data[i]);
  endtask

  task write_checked(int offset, logic [31:0] data);
    bit slverr;
    env.write(offset, data, 4'hF, slverr);
    if (slverr !== 1'b0) error($sformatf("write of %08h to %03h ends with PSLVERR", data, offset));
  endtask

  // CONTROL[1] and STATUS[1] as read now
  task read_pending(output bit control_bit, output bit status_bit);
    logic [31:0] data;
    env.read(RegControl, data);
    control_bit = data[CtrlCommitBit];
    env.read(RegStatus, data);
    status_bit = data[StatusCommitBit];
  endtask

  // the refusal as software sees it: no request pending, CONFIG set and then cleared by W1C, the active set
  // as before
  task expect_refused(string what);
    bit control_bit;
    bit status_bit;
    read_pending(control_bit, status_bit);
    if (control_bit !== 1'b0 || status_bit !== 1'b0)
      error($sformatf("%s: request still pending after the refusal (CONTROL %b, STATUS %b)", what, control_bit,
                      status_bit));
    expect_irq(IrqConfig, 1, what);
    write_checked(RegIrqStatus, 32'(1 << IrqConfig));
    expect_irq(IrqConfig, 0, {what, ", after W1C"});
    if (env.model.active != cfg) error($sformatf("%s: model's active set %s, the test expects %s", what,
                                                 cfi_ecf_cfg_string(env.model.active), cfi_ecf_cfg_string(cfg)));
    refused++;
  endtask

  // one illegal request
  task illegal(int kind, int meet);
    cfi_ecf_cfg_t bad;
    cfi_ecf_cfg_t legal_set;
    bit control_bit;
    bit status_bit;
    string what;
    int size;
    longint base;
    logic [31:0] data[$];
    int offsets[$];
    cfi_ecf_model_regs shadow;
    int last;
    longint mark;

    bad = make_illegal(draw(int'(cfg.start_page)), kind);
    bad.start_page = cfg.start_page;
    if (cfi_ecf_tb_cfg::legal(bad) || cfi_ecf_cfg_legal(bad))
      error($sformatf("test: set meant to be illegal (%s) passes a legality check: %s", kind_name(kind),
                      cfi_ecf_cfg_string(bad)));
    what = $sformatf("illegal set (%s, %s) %s", kind_name(kind), meet_name(meet), cfi_ecf_cfg_string(bad));
    $display("illegal: %s", what);
    kinds_seen[kind]++;
    meets_seen[meet]++;
    size = int'(cfg.frames) * int'(cfg.pixels);
    case (meet)
      MeetInBlock: begin
        // committed part way through a block; refused on the next edge, the block goes on with the active set
        env.wait_stream_idle();
        base = env.driver.accepted;
        send_block(cfg, DataClutter);
        mark = base + longint'($urandom_range(1, size - 1));
        while (env.driver.accepted < mark) env.wait_cycles(1);
        program_checked(bad);
        write_checked(RegControl, 32'h3);
        expect_refused(what);
      end
      MeetDisabled: begin
        env.wait_stream_idle();
        env.disable_block();
        if ($urandom_range(0, 1)) env.wait_drained();
        program_checked(bad);
        write_checked(RegControl, 32'h2);
        expect_refused(what);
        env.enable();
      end
      MeetEnableCommit: begin
        env.wait_stream_idle();
        env.disable_block();
        program_checked(bad);
        write_checked(RegControl, 32'h3);
        expect_refused(what);
      end
      default: begin
        // a legal request waits for a block start; one shadow write makes the set illegal. The edge after
        // that write neither applies nor refuses, so the request still reads pending right after the write
        // and is refused on the edge after.
        env.wait_stream_idle();
        legal_set = draw(int'(cfg.start_page));
        program_checked(legal_set);
        write_checked(RegControl, 32'h3);
        env.wait_cycles($urandom_range(0, 20));
        shadow = new();
        cfi_ecf_tb_cfg::image(legal_set, offsets, data);
        foreach (offsets[i]) shadow.write(offsets[i], data[i], 4'hF);
        cfi_ecf_tb_cfg::image(bad, offsets, data);

        // the fields of the illegal set one by one, up to the write that makes the set illegal
        last = -1;
        foreach (offsets[i]) begin
          if (shadow.read(offsets[i]) == data[i]) continue;
          shadow.write(offsets[i], data[i], 4'hF);
          if (!cfi_ecf_tb_cfg::legal(shadow.cfg())) begin
            last = i;
            break;
          end
          write_checked(offsets[i], data[i]);
        end
        if (last < 0) begin
          error("test: the illegal set's fields never made the shadows illegal");
          return;
        end
        noise_turn.get();
        write_checked(offsets[last], data[last]);
        read_pending(control_bit, status_bit);
        noise_turn.put();
        if (control_bit !== 1'b1)
          error($sformatf("%s: request not pending in the cycle after the shadow write", what));
        env.wait_cycles(2);
        expect_refused(what);
      end
    endcase

    // traffic goes on with the active set; sometimes a block shaped as the refused set, which the active set
    // frames
    if (kind >= 5 && int'(bad.frames) * int'(bad.pixels) <= 4096 && $urandom_range(0, 3) == 0)
      send_block(bad, DataClutter);
    traffic(cfg, $urandom_range(1, 3));
  endtask

  // a legal set committed under traffic, applied at the next block start
  task legal_commit();
    cfi_ecf_cfg_t next;
    logic [31:0] data;
    page = 1 - page;
    next = draw(page);
    env.wait_stream_idle();
    write_checked(RegIrqStatus, 32'(1 << IrqConfig));
    load(next);
    program_checked(next);
    if ($urandom_range(0, 2) == 0) begin
      env.disable_block();
      write_checked(RegControl, 32'h2);
      env.read(RegControl, data);
      if (data[CtrlCommitBit] !== 1'b0) error("legal set while disabled: request still pending");
      env.enable();
    end else begin
      write_checked(RegControl, 32'h3);
      env.read(RegControl, data);
      if (data[CtrlCommitBit] !== 1'b1) error("legal set while enabled: request not pending before a block start");
    end
    expect_irq(IrqConfig, 0, $sformatf("legal set %s", cfi_ecf_cfg_string(next)));
    cfg = next;
    applied++;
    $display("illegal: legal set %s", cfi_ecf_cfg_string(cfg));
    traffic(cfg, $urandom_range(1, 3));
  endtask

  task body();
    int kinds[$];
    int meets[$];
    random_cfg = new();
    noise_turn = new(1);
    env.driver.gap_percent = arg("gaps", $urandom_range(0, 15));
    env.sink.ready_percent = arg("ready", $urandom_range(0, 1) ? 100 : $urandom_range(50, 100));
    env.sink.stall_percent = arg("stalls", $urandom_range(0, 2));
    $display("illegal: gaps %0d%%, output ready %0d%%, long stalls %0d per mille", env.driver.gap_percent,
             env.sink.ready_percent, env.sink.stall_percent);
    page = $urandom_range(0, 1);
    cfg = draw(page);
    env.load_basis(int'(cfg.start_page), int'(cfg.frames), $urandom_range(0, 1));
    env.write_reg(RegIrqEnable, $urandom_range(0, 1) ? 32'h3F : 32'($urandom_range(0, 63)));
    env.program_cfg(cfg);
    env.commit();
    env.enable();
    fork
      bus_noise();
    join_none
    traffic(cfg, 1);

    // every kind once and every way of meeting the block in turn, both in random order, with legal commits
    // between
    for (int kind = 0; kind < Kinds; kind++) kinds.push_back(kind);
    repeat (arg("extra", 0)) kinds.push_back($urandom_range(0, Kinds - 1));
    kinds.shuffle();
    foreach (kinds[i]) meets.push_back(i % Meets);
    meets.shuffle();
    foreach (kinds[i]) begin
      if ($urandom_range(0, 2) == 0) legal_commit();
      illegal(kinds[i], meets[i]);
    end
    legal_commit();
    env.wait_drained();
    stop_bus_noise = 1;
    $display("illegal: %0d requests refused, %0d legal sets applied", refused, applied);
    for (int meet = 0; meet < Meets; meet++) $display("illegal: %0d requests %s", meets_seen[meet], meet_name(meet));
    if (refused != kinds.size()) error($sformatf("%0d refusals seen for %0d illegal sets", refused, kinds.size()));
  endtask

endclass
