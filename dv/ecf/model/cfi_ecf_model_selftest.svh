class cfi_ecf_model_selftest;

  static int failures;
  static cfi_ecf_model model;
  static longint now;

  static function void check_int(string what, longint seen, longint expected);
    if (seen !== expected) begin
      failures++;
      $error("ecf model self-test: %s is %0d, expected %0d", what, seen, expected);
    end
  endfunction

  static function void check_near(string what, longint seen, longint expected, longint tolerance);
    if (seen > expected + tolerance || seen < expected - tolerance) begin
      failures++;
      $error("ecf model self-test: %s is %0d, expected %0d within %0d", what, seen, expected, tolerance);
    end
  endfunction

  static function void check_bit(string what, bit condition);
    if (!condition) begin
      failures++;
      $error("ecf model self-test: %s does not hold", what);
    end
  endfunction

  // reciprocal square root

  static function void rsqrt_cases();
    longint mant;
    int exp;
    real error;
    cfi_ecf_wide_t x;
    for (int k = 0; k <= 38; k++) begin
      cfi_ecf_rsqrt_model::rsqrt(cfi_ecf_wide_t'(1) <<< (2 * k), mant, exp);
      check_int($sformatf("rsqrt(4^%0d) mantissa", k), mant, (1 << 26) - 1);
      check_int($sformatf("rsqrt(4^%0d) exponent", k), exp, -26 - k);
    end
    cfi_ecf_rsqrt_model::rsqrt(0, mant, exp);
    check_int("rsqrt(0) mantissa", mant, 0);
    check_int("rsqrt(0) exponent", exp, 0);
    cfi_ecf_rsqrt_model::rsqrt(2, mant, exp);
    check_int("rsqrt(2) mantissa", mant, 47453133);
    cfi_ecf_rsqrt_model::rsqrt((cfi_ecf_wide_t'(1) <<< 66) - 1, mant, exp);
    check_int("rsqrt(2^66 - 1) mantissa", mant, 1 << 25);
    check_int("rsqrt(2^66 - 1) exponent", exp, -58);
    cfi_ecf_rsqrt_model::rsqrt((cfi_ecf_wide_t'(1) <<< 78) - 1, mant, exp);
    check_int("rsqrt(2^78 - 1) mantissa", mant, 1 << 25);
    check_int("rsqrt(2^78 - 1) exponent", exp, -64);

    // the stated bound, on a sweep of lengths
    for (int length = 1; length <= 78; length++) begin
      for (int step = 0; step < 8; step++) begin
        x = (cfi_ecf_wide_t'(1) <<< (length - 1)) + (cfi_ecf_wide_t'(step * 7919 + 1) <<< (length > 16 ? length - 16 : 0));
        if (cfi_ecf_bit_length(x) != length) x = cfi_ecf_wide_t'(1) <<< (length - 1);
        cfi_ecf_rsqrt_model::rsqrt(x, mant, exp);
        error = real'(mant) * (2.0 ** exp) * $sqrt(real'(x)) - 1.0;
        if (error < 0) error = -error;
        check_bit($sformatf("rsqrt bound at length %0d step %0d", length, step), error <= 2.0 ** -25);
      end
    end
  endfunction

  // output rounding and saturation

  static function void output_cases();
    bit clipped;
    check_int("round 2048", $signed(cfi_ecf_filter_model::output_part(2048, 0, clipped)), 1);
    check_int("round 2047", $signed(cfi_ecf_filter_model::output_part(2047, 0, clipped)), 0);
    check_int("round -2048", $signed(cfi_ecf_filter_model::output_part(-2048, 0, clipped)), 0);
    check_int("round -2049", $signed(cfi_ecf_filter_model::output_part(-2049, 0, clipped)), -1);
    check_int("round 6144", $signed(cfi_ecf_filter_model::output_part(6144, 0, clipped)), 2);
    check_int("gain 11", $signed(cfi_ecf_filter_model::output_part(1, 11, clipped)), 1);
    check_int("gain 10", $signed(cfi_ecf_filter_model::output_part(1, 10, clipped)), 0);
    check_int("top value", $signed(cfi_ecf_filter_model::output_part(32767 * 4096 + 2047, 0, clipped)), 32767);
    check_int("top value clip", clipped, 0);
    check_int("above top", $signed(cfi_ecf_filter_model::output_part(32767 * 4096 + 2048, 0, clipped)), 32767);
    check_int("above top clip", clipped, 1);
    check_int("bottom value", $signed(cfi_ecf_filter_model::output_part(-32768 * 4096 - 2048, 0, clipped)), -32768);
    check_int("bottom value clip", clipped, 0);
    check_int("below bottom", $signed(cfi_ecf_filter_model::output_part(-32768 * 4096 - 2049, 0, clipped)), -32768);
    check_int("below bottom clip", clipped, 1);
    check_int("full gain", $signed(cfi_ecf_filter_model::output_part(32'h7FFF_FFFF, 15, clipped)), 32767);
    check_int("full gain clip", clipped, 1);
  endfunction

  // Rayleigh-Ritz step on a 2 x 2 matrix: a = b = 2^26, h = 2^24 give c = 94906266 and sigma = 94906265 in
  // s1.27, one rotation, and identity rotations after it. The rotated diagonal is exact, and the rounding of
  // Q to s1.26 takes the half-way -47453132.5 up.

  static function void jacobi_case();
    cfi_ecf_ritz_model ritz;
    longint h_re[VectorsMax][VectorsMax];
    longint h_im[VectorsMax][VectorsMax];
    bit zero[VectorsMax];
    cfi_ecf_wide_t c;
    cfi_ecf_wide_t sr;
    cfi_ecf_wide_t si;
    cfi_ecf_cfg_t cfg;
    foreach (h_re[i, j]) begin
      h_re[i][j] = 0;
      h_im[i][j] = 0;
    end
    foreach (zero[j]) zero[j] = 0;
    h_re[0][0] = 1 << 26;
    h_re[1][1] = 1 << 26;
    h_re[0][1] = 1 << 24;
    cfi_ecf_ritz_model::rotation(1 << 26, 1 << 26, 1 << 24, 0, c, sr, si);
    check_int("2x2 c", c, 94906266);
    check_int("2x2 sigma re", sr, 94906265);
    check_int("2x2 sigma im", si, 0);
    cfg = CfgReset;
    cfg.vectors = 2;
    cfg.rank = 0;
    cfg.rank_max = 0;
    ritz = new();
    ritz.step(cfg, 2, h_re, h_im, zero, 1 << 28);
    check_int("2x2 H[0][0]", ritz.h_re[0][0], 50331648);
    check_int("2x2 H[1][1]", ritz.h_re[1][1], 83886080);
    check_int("2x2 H[0][1]", ritz.h_re[0][1], 0);
    check_int("2x2 order 0", ritz.order[0], 1);
    check_int("2x2 order 1", ritz.order[1], 0);
    check_int("2x2 order 2", ritz.order[2], 2);
    check_int("2x2 ritz 0", ritz.ritz_sorted[0], 1310720);
    check_int("2x2 ritz 1", ritz.ritz_sorted[1], 786432);
    check_int("2x2 RITZ 0", ritz.ritz[0], 20480);
    check_int("2x2 RITZ 1", ritz.ritz[1], 12288);
    check_int("2x2 RITZ 2", ritz.ritz[2], 0);
    check_int("2x2 Q[0][0]", ritz.q_re[0][0], 47453133);
    check_int("2x2 Q[0][1]", ritz.q_re[0][1], 47453133);
    check_int("2x2 Q[1][0]", ritz.q_re[1][0], -47453132);
    check_int("2x2 Q[1][1]", ritz.q_re[1][1], 47453133);
    check_int("2x2 Q[0][0] im", ritz.q_im[0][0], 0);
    check_int("2x2 zero count", ritz.zero_count, 0);
    check_int("2x2 rank", ritz.rank, 0);

    // a zeroed column stays a unit column and sorts last
    zero[0] = 1;
    ritz.step(cfg, 2, h_re, h_im, zero, 1 << 28);
    check_int("2x2 zeroed Q[0][0]", ritz.q_re[0][0], 1 << 26);
    check_int("2x2 zeroed Q[1][0]", ritz.q_re[1][0], 0);
    check_int("2x2 zeroed order 0", ritz.order[0], 1);
    check_int("2x2 zeroed ritz 0", ritz.ritz_sorted[0], 1 << 20);
    check_int("2x2 zeroed RITZ 0", ritz.ritz[0], 1 << 14);
    check_int("2x2 zeroed ritz 1", ritz.ritz[1], 0);
    check_int("2x2 zeroed count", ritz.zero_count, 1);
  endfunction

  // rank rule, adaptive: 30-bit values against tau * trace_n, and RITZ rounded and clamped
  static function void rank_cases();
    cfi_ecf_cfg_t cfg;
    longint sorted[VectorsMax];
    int order[VectorsMax];
    bit active[VectorsMax];
    cfg = CfgReset;
    cfg.vectors = 8;
    cfg.rank_mode = RankAdaptive;
    cfg.rank_min = 1;
    cfg.rank_max = 6;
    cfg.tau = 16'h0100;
    foreach (order[p]) begin
      order[p] = p;
      active[p] = p < 8;
    end
    sorted = '{6400000, 3200000, 1048576, 1048575, 5, 4, 3, 2};
    check_int("adaptive rank at the threshold", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, 1 << 28), 3);
    check_int("adaptive rank at the threshold, trace_n + 1", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, (1 << 28) + 1), 2);
    check_int("zero trace rank", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, 0), 0);
    active[1] = 0;
    check_int("adaptive rank stops at a zeroed column", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, 1 << 28), 1);
    cfg.tau = 0;
    active[1] = 1;
    check_int("adaptive rank clamped to k_max", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, 1 << 28), 6);
    cfg.rank_mode = RankFixed;
    cfg.rank = 4;
    check_int("fixed rank", cfi_ecf_ritz_model::pick_rank(cfg, 8, sorted, order, active, 1 << 28), 4);
    check_int("RITZ rounds down", cfi_ecf_ritz_model::register_value(95), 1);
    check_int("RITZ rounds half up", cfi_ecf_ritz_model::register_value(96), 2);
    check_int("RITZ below the clamp", cfi_ecf_ritz_model::register_value((longint'(1) << 30) - 97), (1 << 24) - 2);
    check_int("RITZ clamped", cfi_ecf_ritz_model::register_value((longint'(1) << 30) - 1), (1 << 24) - 1);
  endfunction

  // counters

  static function void count_cases();
    cfi_ecf_lag_count count;
    longint unsigned low;
    longint unsigned high;
    count = new(4);
    count.preset(64'hFFFF_FFFE);
    count.event_at(10);
    count.event_at(11);
    count.event_at(12);
    count.range(20, low, high);
    check_int("saturated count low", low, 64'hFFFF_FFFF);
    check_int("saturated count high", high, 64'hFFFF_FFFF);

    // an event on the clearing edge counts, one just before it may or may not
    count.event_at(30);
    count.clear_at(30);
    count.range(40, low, high);
    check_int("event on the clearing edge", low, 1);
    check_int("event on the clearing edge, high", high, 1);
    count.event_at(48);
    count.clear_at(50);
    count.range(60, low, high);
    check_int("event before the clear, low", low, 0);
    check_int("event before the clear, high", high, 1);
    count.event_at(70);
    count.range(70, low, high);
    check_int("event not yet landed, low", low, 0);
    check_int("event not yet landed, high", high, 2);
  endfunction

  // system helpers: one event a cycle, APB accesses two cycles each

  static function void tick(int cycles = 1);
    now += cycles;
    model.at(now);
  endfunction

  static function int write(int addr, logic [31:0] data);
    tick(2);
    return model.apb_write(addr, data, 4'hF);
  endfunction

  static function cfi_ecf_read_t read(int addr);
    tick(2);
    return model.apb_read(addr);
  endfunction

  static function void expect_read(string what, int addr, logic [31:0] expected, logic [31:0] mask = '1);
    cfi_ecf_read_t answer;
    answer = read(addr);
    check_bit($sformatf("%s decided", what), (answer.mask & mask) == mask);
    check_int(what, answer.data & mask, expected & mask);
  endfunction

  static function void beat(bit block_start, bit frame_start, int i, int q);
    tick();
    model.in_beat({block_start, frame_start}, {q[15:0], i[15:0]});
  endfunction

  // a block in frame-major order, beats of frame f numbered by length[f], sample value by seed
  static function void send_block(int frames, int pixels, int seed, int extra_frame = -1, int extra = 0,
                                  bit zero = 0);
    for (int f = 0; f < frames; f++) begin
      int length;
      length = pixels + (f == extra_frame ? extra : 0);
      for (int p = 0; p < length; p++) begin
        int i;
        int q;
        i = zero ? 0 : ((p * 37 + f * 11 + seed * 101) % 2001) - 1000;
        q = zero ? 0 : ((p * 53 + f * 7 + seed * 29) % 1501) - 750;
        beat(f == 0 && p == 0, f != 0 && p == 0, i, q);
      end
    end
  endfunction

  static function void configure(int frames, int pixels, int vectors, int iters, int rank);
    void'(write(RegFrames, frames));
    void'(write(RegPixels, pixels));
    void'(write(RegSubspace, vectors | (iters << 8)));
    void'(write(RegRank, rank | ((vectors - 2) << 24)));
    void'(write(RegControl, 32'h2));
  endfunction

  // a polynomial-like start basis on both pages
  static function void load_start();
    for (int page = 0; page < 2; page++) begin
      for (int j = 0; j < 8; j++) begin
        for (int n = 0; n < 32; n++) begin
          int value;
          value = 4096 - ((j * n * 397 + j * 1000) % 8192);
          void'(write(int'(RegStartBase) + page * int'(RegStartPageStride) + j * int'(RegStartVectorStride) + 4 * n,
                      {16'(j * 31 - n), 16'(value)}));
        end
      end
    end
  endfunction

  // takes every beat the model expects, as a design that matches would give them
  static function void drain_output();
    while (model.blocks.size() > 0) begin
      cfi_ecf_exp_block block;
      block = model.blocks[0];
      tick();
      if (!block.computed) begin
        block.first_out_cycle = now;
        model.compute(block);
      end
      begin
        cfi_ecf_out_beat_t expected;
        string message;
        expected = block.expected(block.taken);
        message = model.out_beat(expected.tdata, expected.tuser, expected.tlast);
        check_bit({"own beat accepted: ", message}, message == "");
      end
    end
  endfunction

  static function void framing_cases();
    model = new(4);
    now = 0;
    tick();
    load_start();
    configure(8, 64, 4, 2, 2);
    expect_read("frames applied", RegControl, 32'h0);
    void'(write(RegControl, 32'h1));

    // beats before the first block start
    beat(0, 0, 1, 1);
    beat(0, 1, 1, 1);
    beat(0, 0, 1, 1);

    // a block, then one with one extra beat and five extra beats after its last frame
    send_block(8, 64, 1);
    check_int("complete blocks", model.blocks.size(), 1);
    send_block(8, 64, 2, 7, 1);
    for (int i = 0; i < 5; i++) beat(0, i == 2, 3, 3);
    check_int("complete blocks after an overlong last frame", model.blocks.size(), 2);

    // an extra beat in a middle frame, and a frame one beat short
    send_block(8, 64, 3, 3, 1);
    send_block(8, 64, 4, 2, -1);
    check_int("complete blocks after two drops", model.blocks.size(), 2);

    // a block cut short by the next block start, which completes
    send_block(5, 64, 5);
    send_block(8, 64, 6);
    check_int("complete blocks after a cut", model.blocks.size(), 3);

    // ENABLE cleared in mid-block
    send_block(3, 64, 7);
    void'(write(RegControl, 32'h0));
    tick(10);
    expect_read("stray beats", RegStrayBeats, 3 + 6 + 257 + 320);
    expect_read("dropped blocks", RegBlocksDropped, 4);
    expect_read("dropped interrupt", RegIrqStatus, 32'h4, 32'h4);
    expect_read("busy while blocks wait", RegStatus, 32'h20, 32'h25);

    drain_output();
    tick(10);
    expect_read("blocks done", RegBlocksDone, 3);
    expect_read("done and stopped", RegIrqStatus, 32'h7, 32'h7);
    expect_read("idle", RegStatus, 32'h0, 32'h27);
    check_int("framing mismatches", model.mismatches, 0);

    // counter saturation, and an event on the edge of its clear
    model.counters[CountStray].preset(64'hFFFF_FFFE);
    beat(0, 0, 0, 0);
    beat(0, 0, 0, 0);
    beat(0, 0, 0, 0);
    tick(10);
    expect_read("saturated stray count", RegStrayBeats, 32'hFFFF_FFFF);
    tick();
    model.in_beat(2'b00, '0);
    void'(model.apb_write(RegStrayBeats, '0, 4'h0));
    tick(10);
    expect_read("count of the clearing edge", RegStrayBeats, 1);
  endfunction

  // the solve-time table of the eigen solver chapter, and J(K) and the rounds of the Rayleigh-Ritz chapter
  static function void timing_cases();
    int jacobi[9];
    int rounds[9];
    jacobi = '{0, 0, 154, 572, 572, 1164, 1164, 1897, 1897};
    rounds = '{0, 0, 4, 15, 15, 30, 30, 49, 49};
    for (int k = VectorsMin; k <= VectorsMax; k++) begin
      check_int($sformatf("J(%0d)", k), cfi_ecf_timing::jacobi_time(k), jacobi[k]);
      check_int($sformatf("Jacobi rounds at K = %0d", k), cfi_ecf_ritz_model::sweeps(k) * (k + k % 2 - 1), rounds[k]);
    end
    check_int("T(32, 8, 8)", cfi_ecf_timing::solve_time(32, 8, 8), 7968);
    check_int("Hold(32, 8, 8)", cfi_ecf_timing::hold_time(32, 8, 8), 5913);
    check_int("T(8, 2, 1)", cfi_ecf_timing::solve_time(8, 2, 1), 314);
    check_int("Hold(8, 2, 1)", cfi_ecf_timing::hold_time(8, 2, 1), 119);
  endfunction

  // a dropped block's start page, after a write clearing ENABLE on edge w and after a block start on edge a
  // that drops it and applies the other page
  static function void drop_page_case();
    model = new(4);
    now = 0;
    tick();
    load_start();
    configure(8, 64, 4, 2, 2);
    void'(write(RegControl, 32'h1));
    send_block(3, 64, 1);
    void'(write(RegControl, 32'h0));
    for (int d = 1; d <= 3; d++)
      check_int($sformatf("page 0 on edge w + %0d", d), model.page_in_use(0, now + d), d <= 2);
    void'(write(RegControl, 32'h1));
    send_block(3, 64, 2);
    void'(write(RegStart, 32'h100));
    void'(write(RegControl, 32'h3));
    beat(1, 0, 5, 5);
    check_int("page 1 applied by the block start", int'(model.active.start_page), 1);
    for (int d = 0; d <= 2; d++)
      check_int($sformatf("page 0 on edge a + %0d", d), model.page_in_use(0, now + d), d <= 1);
  endfunction

  static function void register_cases();
    cfi_ecf_read_t answer;
    model = new(4);
    now = 0;
    tick();
    expect_read("id", RegId, 32'hECF0_0101);
    expect_read("subspace reset value", RegSubspace, 32'h0404);
    expect_read("rank reset value", RegRank, 32'h0200_0002);
    expect_read("tau reset value", RegTau, 32'h0100);
    answer = read(12'h03C);
    check_int("unmapped read error", answer.slverr, 1);
    check_int("unmapped write error", write(12'h090, '1), 1);
    check_int("read-only write", write(RegId, '1), 0);

    // an illegal set is refused on the edge after the request
    void'(write(RegFrames, 63));
    void'(write(RegControl, 32'h2));
    tick(6);
    expect_read("refused commit clears the request", RegControl, 32'h0);
    expect_read("config interrupt", RegIrqStatus, 32'h10, 32'h10);
    check_int("active N after refusal", model.active.frames, 16);

    // with ENABLE set a legal request waits for a block start
    void'(write(RegFrames, 8));
    void'(write(RegPixels, 64));
    void'(write(RegControl, 32'h1));
    void'(write(RegControl, 32'h3));
    tick(4);
    check_int("request waits for a block start", model.pending, 1);
    check_int("write to the active start page", write(int'(RegStartBase), 1), 1);
    check_int("write to the free start page", write(int'(RegStartBase) + int'(RegStartPageStride), 1), 0);

    // a block start on the edge after a shadow write leaves the request pending
    void'(write(RegGain, 5));
    beat(1, 0, 0, 0);
    check_int("stale edge decides nothing", model.pending, 1);
    check_int("block before the commit", model.building.cfg.frames, 16);

    // the next block start applies it, with the new set for its own framing
    tick(3);
    beat(1, 0, 0, 0);
    check_int("block start applies the request", model.pending, 0);
    check_int("block gain", model.building.cfg.gain, 5);
    check_int("block frames", model.building.cfg.frames, 8);
    tick(6);
    expect_read("cut block counted", RegBlocksDropped, 1);
    expect_read("basis interrupt", RegIrqStatus, 32'h20, 32'h20);
  endfunction

  // an all-zero block gives rank 0, zeroed columns and zero output
  static function void zero_block_case();
    model = new(4);
    now = 0;
    tick();
    load_start();
    configure(8, 64, 4, 3, 2);
    void'(write(RegControl, 32'h1));
    send_block(8, 64, 0, -1, 0, 1);
    tick(5);
    model.blocks[0].first_out_cycle = now;
    model.compute(model.blocks[0]);
    check_int("zero block rank", model.blocks[0].results[0].rank, 0);
    check_int("zero block zeroed columns", model.blocks[0].results[0].status.zero_columns, 4);
    check_int("zero block exponent", model.blocks[0].results[0].status.exponent, 0);
    for (int position = 0; position < 512; position++) begin
      cfi_ecf_out_beat_t expected;
      expected = model.blocks[0].expected(position);
      check_int("zero block output", expected.tdata, 0);
      check_int("zero block tuser", expected.tuser, {4'd0, position == 0, position % 8 == 0});
      check_int("zero block tlast", expected.tlast, position == 511);
    end
    drain_output();
    tick(10);
    expect_read("zero block last block", RegLastBlock, 32'h8000_0040);
    expect_read("zero block ritz 0", RegRitzBase, 0);
  endfunction

  // a saturated sample counts when its beat is taken, whatever the backpressure before
  static function void saturation_case();
    cfi_ecf_exp_block block;
    string message;
    model = new(4);
    now = 0;
    tick();
    load_start();
    void'(write(RegGain, 15));
    configure(8, 64, 2, 1, 0);
    void'(write(RegControl, 32'h1));
    send_block(8, 64, 9);
    tick(5);
    block = model.blocks[0];
    model.out_valid();
    check_int("rank of the pass-through block", block.results[0].rank, 0);
    check_int("first sample saturated", block.results[0].saturated[0], 1);
    for (int i = 0; i < 8; i++) begin
      tick();
      model.out_valid();
    end
    expect_read("nothing counted while held", RegSaturated, 0);
    expect_read("no saturation interrupt while held", RegIrqStatus, 32'h0, 32'h8);
    tick();
    model.out_valid();
    message = model.out_beat(block.expected(0).tdata, block.expected(0).tuser, block.expected(0).tlast);
    check_bit("held beat taken", message == "");
    tick(8);
    expect_read("taken beat counted", RegSaturated, 1);
    expect_read("saturation interrupt", RegIrqStatus, 32'h8, 32'h8);
    tick();
    model.out_valid();
    tick(8);
    expect_read("next beat offered, not taken", RegSaturated, 1);
  endfunction

  // takes one block's beats as the model expects them, from its first candidate
  static function void drain_block();
    cfi_ecf_exp_block block;
    block = model.blocks[0];
    while (model.blocks.size() > 0 && model.blocks[0] == block) begin
      cfi_ecf_out_beat_t expected;
      string message;
      tick();
      model.out_valid();
      expected = block.expected(block.taken);
      message = model.out_beat(expected.tdata, expected.tuser, expected.tlast);
      check_bit({"own beat accepted: ", message}, message == "");
    end
  endfunction

  // warm start against ENABLE low cycles before, between and around the publication window
  static function void warm_case();
    cfi_ecf_exp_block block;
    longint complete;
    model = new(4);
    now = 0;
    tick();
    load_start();
    void'(write(RegStart, 1));
    configure(8, 64, 4, 2, 2);
    void'(write(RegControl, 32'h1));

    // the first block starts from its page, the second from the first one's result
    send_block(8, 64, 11);
    send_block(8, 64, 12);
    drain_block();
    check_int("first warm-mode block starts cold", model.previous.results[0].started_warm, 0);
    block = model.blocks[0];
    drain_block();
    check_int("second block candidates", block.results.size(), 1);
    check_int("second block starts warm", block.results[0].started_warm, 1);
    tick(10);
    expect_read("warm-valid flag after the publications", RegStatus, 32'h40, 32'h40);

    // an ENABLE low cycle after the publication clears the flag
    void'(write(RegControl, 32'h0));
    expect_read("flag cleared while disabled", RegStatus, 32'h0, 32'h40);
    void'(write(RegControl, 32'h1));
    send_block(8, 64, 13);
    block = model.blocks[0];
    drain_block();
    check_int("block after a disable starts cold", block.results[0].started_warm, 0);
    check_int("block after a disable candidates", block.results.size(), 1);

    // ENABLE low before the earliest publication of the block before leaves the flag set
    send_block(8, 64, 14);
    void'(write(RegControl, 32'h0));
    void'(write(RegControl, 32'h1));
    send_block(8, 64, 15);
    drain_block();
    block = model.blocks[0];
    drain_block();
    check_int("disable before the publication window", block.results[0].started_warm, 1);
    check_int("disable before the publication window, candidates", block.results.size(), 1);

    // ENABLE low inside the window leaves both starts open until the beats tell them apart
    send_block(8, 64, 16);
    complete = now;
    while (now < complete + 1700) tick();
    void'(write(RegControl, 32'h0));
    void'(write(RegControl, 32'h1));
    send_block(8, 64, 17);
    drain_block();
    block = model.blocks[0];
    tick();
    model.out_valid();
    check_int("disable inside the window, candidates", block.results.size(), 2);
    drain_block();
    check_int("the beats pick the cold start", block.results.size(), 1);
    check_int("the cold start is kept", block.results[0].started_warm, 0);
  endfunction

  // x_p[n] = a_p (1 + i) i^n: C is rank one and its eigenvector is the mode i^n itself
  static function void rank_one_case();
    cfi_ecf_solver_model solver;
    cfi_ecf_cfg_t cfg;
    longint c_re[32][32];
    longint c_im[32][32];
    longint trace;
    logic [StartRowW-1:0] start_rows[32];
    int xi[];
    int xq[];
    longint energy;
    real lambda;
    real ritz_value;
    int pixels;
    int sign_i[4];
    int sign_q[4];
    longint v0_re;
    longint v0_im;
    longint unit;

    // C[0][1] = x[0] conj(x[1]) for x[0] = 1 and x[1] = i
    xi = '{1, 0};
    xq = '{0, 1};
    cfi_ecf_corr_model::run(2, 1, xi, xq, c_re, c_im, trace);
    check_int("C[0][1] of 1 and i, real", c_re[0][1], 0);
    check_int("C[0][1] of 1 and i, imaginary", c_im[0][1], -1);

    pixels = 64;
    cfg = CfgReset;
    cfg.frames = 8;
    cfg.pixels = 64;
    cfg.vectors = 4;
    cfg.iters = 3;
    cfg.rank = 2;
    sign_i = '{1, -1, -1, 1};
    sign_q = '{1, 1, -1, -1};
    xi = new[8 * pixels];
    xq = new[8 * pixels];
    energy = 0;
    for (int p = 0; p < pixels; p++) begin
      int a;
      a = (p * 97) % 4001 - 2000;
      energy += 2 * longint'(a) * a;
      for (int n = 0; n < 8; n++) begin
        xi[n * pixels + p] = a * sign_i[n % 4];
        xq[n * pixels + p] = a * sign_q[n % 4];
      end
    end
    cfi_ecf_corr_model::run(8, pixels, xi, xq, c_re, c_im, trace);
    check_int("rank one trace", trace, 8 * energy);
    check_int("rank one C[0][5]", c_re[0][5], 0);
    check_int("rank one C[0][5] im", c_im[0][5], -energy);
    check_int("rank one C[0][6]", c_re[0][6], -energy);
    foreach (start_rows[n])
      for (int j = 0; j < 8; j++)
        start_rows[n][32*j+:32] = {16'(j * 300 - n * 20), 16'(4096 - ((j * n * 397 + j * 1000) % 8192))};
    solver = new();
    solver.solve_block(cfg, c_re, c_im, trace, start_rows, 1);

    // v_0 = i^n / sqrt(8) up to a common phase; the other columns are zeroed
    check_int("rank one zeroed columns", solver.status.zero_columns, 3);
    check_int("rank one rank", solver.rank, 2);
    v0_re = longint'($signed(solver.basis_rows[0][BasisW-1:0]));
    v0_im = longint'($signed(solver.basis_rows[0][BasisWordW-1:BasisW]));
    unit = (longint'(1) <<< (2 * BasisFrac)) / 8;
    for (int n = 0; n < 8; n++) begin
      longint re;
      longint im;
      re = longint'($signed(solver.basis_rows[n][BasisW-1:0]));
      im = longint'($signed(solver.basis_rows[n][BasisWordW-1:BasisW]));
      check_near($sformatf("rank one |v0[%0d]|^2", n), (re * re + im * im) >>> (2 * BasisFrac - 24),
                 (longint'(1) <<< 24) / 8, 8);
      check_near($sformatf("rank one v0[%0d] conj(v0[0]), real", n), re * v0_re + im * v0_im,
                 n % 2 == 1 ? 0 : n % 4 == 0 ? unit : -unit, longint'(1) <<< (2 * BasisFrac - 18));
      check_near($sformatf("rank one v0[%0d] conj(v0[0]), imaginary", n), im * v0_re - re * v0_im,
                 n % 2 == 0 ? 0 : n % 4 == 1 ? unit : -unit, longint'(1) <<< (2 * BasisFrac - 18));
      check_int($sformatf("rank one v1[%0d]", n), solver.basis_rows[n][BasisWordW+:BasisWordW], 0);
    end
    lambda = real'(8 * energy);
    ritz_value = real'(solver.ritz[0]) * (2.0 ** solver.status.exponent);
    check_bit("rank one Ritz value", ritz_value > lambda * (1.0 - 2.0 ** -18) && ritz_value < lambda * (1.0 + 2.0 ** -18));
    check_int("rank one Ritz value 1", solver.ritz[1], 0);

    // every filtered sample is zero within a rounding
    for (int p = 0; p < pixels; p++) begin
      int pixel_i[];
      int pixel_q[];
      int yi[FramesMax];
      int yq[FramesMax];
      bit saturated;
      logic [31:0] sample;
      pixel_i = new[8];
      pixel_q = new[8];
      for (int n = 0; n < 8; n++) begin
        pixel_i[n] = xi[n * pixels + p];
        pixel_q[n] = xq[n * pixels + p];
      end
      cfi_ecf_filter_model::run(8, solver.rank, solver.basis_rows, pixel_i, pixel_q, yi, yq);
      for (int n = 0; n < 8; n++) begin
        sample = cfi_ecf_filter_model::output_sample(yi[n], yq[n], 0, saturated);
        check_near("rank one output I", $signed(sample[15:0]), 0, 1);
        check_near("rank one output Q", $signed(sample[31:16]), 0, 1);
      end
    end

    // k = 0 passes the ensemble through
    begin
      int yi[FramesMax];
      int yq[FramesMax];
      int pixel_i[];
      int pixel_q[];
      pixel_i = '{5, -7, 32767, -32768, 0, 1, 2, 3};
      pixel_q = '{-1, 2, -32768, 32767, 9, 8, 7, 6};
      cfi_ecf_filter_model::run(8, 0, solver.basis_rows, pixel_i, pixel_q, yi, yq);
      for (int n = 0; n < 8; n++) begin
        check_int("rank zero pass-through I", yi[n], pixel_i[n] * 4096);
        check_int("rank zero pass-through Q", yq[n], pixel_q[n] * 4096);
      end
    end
  endfunction

  // published vectors of noise blocks meet the solver's orthonormality bound, 2^-16 of a unit Gram entry
  static function void gram_case();
    int unsigned state;
    state = 32'h1234_5678;
    for (int c = 0; c < 12; c++) begin
      cfi_ecf_cfg_t cfg;
      logic [StartRowW-1:0] start_rows[32];
      cfi_ecf_solver_model solver;
      int xi[];
      int xq[];
      longint c_re[32][32];
      longint c_im[32][32];
      longint trace;
      int frames;
      int pixels;
      int vectors;
      int scale;
      int live;
      frames = 8 + (c * 7) % 25;
      pixels = 64 + c * 13;
      vectors = 2 + c % (frames - 3 < 7 ? frames - 3 : 7);
      scale = c % 3 == 0 ? 32767 : c % 3 == 1 ? 300 : 5;
      cfg = CfgReset;
      cfg.frames = frames;
      cfg.pixels = pixels;
      cfg.vectors = vectors;
      cfg.iters = 1 + c % 16;
      cfg.rank = 0;
      foreach (start_rows[n]) begin
        for (int w = 0; w < 8; w++) begin
          state = state * 1664525 + 1013904223;
          start_rows[n][32*w+:32] = state;
        end
      end
      xi = new[frames * pixels];
      xq = new[frames * pixels];
      foreach (xi[t]) begin
        state = state * 1664525 + 1013904223;
        xi[t] = int'(state[31:16] % (2 * scale + 1)) - scale;
        xq[t] = int'(state[15:0] % (2 * scale + 1)) - scale;
      end
      cfi_ecf_corr_model::run(frames, pixels, xi, xq, c_re, c_im, trace);
      solver = new();
      solver.solve_block(cfg, c_re, c_im, trace, start_rows, 1);
      live = vectors - int'(solver.status.zero_columns);
      for (int p = 0; p < vectors; p++) begin
        for (int q = 0; q < vectors; q++) begin
          longint sum_re;
          longint sum_im;
          sum_re = 0;
          sum_im = 0;
          for (int n = 0; n < frames; n++) begin
            longint a_re;
            longint a_im;
            longint b_re;
            longint b_im;
            a_re = $signed(solver.basis_rows[n][BasisWordW*p+:BasisW]);
            a_im = $signed(solver.basis_rows[n][BasisWordW*p+BasisW+:BasisW]);
            b_re = $signed(solver.basis_rows[n][BasisWordW*q+:BasisW]);
            b_im = $signed(solver.basis_rows[n][BasisWordW*q+BasisW+:BasisW]);
            sum_re += a_re * b_re + a_im * b_im;
            sum_im += a_re * b_im - a_im * b_re;
          end
          if (p < live && q < live) begin
            check_near($sformatf("Gram %0d [%0d][%0d] real", c, p, q), sum_re,
                       p == q ? longint'(1) <<< (2 * BasisFrac) : 0, longint'(1) <<< (2 * BasisFrac - 16));
            check_near($sformatf("Gram %0d [%0d][%0d] imaginary", c, p, q), sum_im, 0,
                       longint'(1) <<< (2 * BasisFrac - 16));
          end else begin
            check_int($sformatf("zeroed vector %0d [%0d][%0d]", c, p, q), sum_re | sum_im, 0);
          end
        end
      end
    end
  endfunction

  static function int run();
    failures = 0;
    rsqrt_cases();
    output_cases();
    jacobi_case();
    rank_cases();
    count_cases();
    register_cases();
    framing_cases();
    timing_cases();
    drop_page_case();
    zero_block_case();
    saturation_case();
    warm_case();
    rank_one_case();
    gram_case();
    return failures;
  endfunction

endclass
