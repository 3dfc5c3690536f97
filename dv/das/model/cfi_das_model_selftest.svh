// hand-worked vectors for the arithmetic, and short event sequences for the block rules
class cfi_das_model_selftest;

  static int failures;
  static int checks;

  static function void check(string what, longint seen, longint wanted);
    checks++;
    if (seen != wanted) begin
      failures++;
      $display("FAIL %s: seen %0d, expected %0d", what, seen, wanted);
    end
  endfunction

  static function void check_true(string what, bit condition);
    check(what, longint'(condition), 1);
  endfunction

  // single-channel firing: channel 0 at the origin, line 0 with only t0 and psi0 set, window all ones
  static function cfi_das_cfg_t single_cfg();
    cfi_das_cfg_t cfg;
    cfg = CfgReset;
    cfg.channels = 4;
    cfg.samples = 64;
    cfg.lines = 1;
    cfg.depth = 16;
    cfg.rho = '0;
    cfg.alpha = 16'h2000;
    cfg.half_width_min = 27'h001_0000;
    cfg.shift = 0;
    cfg.page = 0;
    cfg.mask = 64'h1;
    return cfg;
  endfunction

  static function cfi_das_model_page single_page(logic [31:0] t0, logic [31:0] psi0, logic [27:0] s0);
    cfi_das_model_page page;
    page = new();
    foreach (page.x[c]) begin
      page.x[c] = '0;
      page.z[c] = '0;
      page.s[c] = s0;
    end
    foreach (page.window[i]) page.window[i] = 17'h10000;
    for (int f = 0; f < LineFields; f++) page.line[0][f] = '0;
    page.line[0][FieldT0] = t0;
    page.line[0][FieldPsi0] = psi0;
    return page;
  endfunction

  // sample n of every channel is I = 100 n + 7, Q = -50 n
  static function cfi_das_model_record ramp_record(int samples);
    cfi_das_model_record record;
    logic [15:0] i;
    logic [15:0] q;
    record = new(4, samples);
    for (int n = 0; n < samples; n++) begin
      i = 16'(100 * n + 7);
      q = 16'(-50 * n);
      for (int c = 0; c < 4; c++) record.set(c, n, {q, i});
    end
    return record;
  endfunction

  static function void check_sample(string what, cfi_das_cfg_t cfg, cfi_das_model_page page,
                                     cfi_das_model_record record, int out_i, int out_q, bit sat = 0);
    logic [31:0] iq;
    bit saturated;
    cfi_das_model_arith::sample(cfg, page, record, 0, 0, iq, saturated);
    check({what, " I"}, longint'($signed(iq[15:0])), out_i);
    check({what, " Q"}, longint'($signed(iq[31:16])), out_q);
    check({what, " saturated"}, longint'(saturated), longint'(sat));
  endfunction

  static function void arithmetic();
    longint h;
    longint gm;
    int lead;
    longint x18;
    longint y18;
    longint u;
    longint w;
    bit hit;
    cfi_das_cfg_t cfg;
    cfi_das_model_page page;
    cfi_das_model_record record;

    // rounded square root
    check("root 0", cfi_das_model_arith::root(0), 0);
    check("root 2", cfi_das_model_arith::root(2), 1);
    check("root 3", cfi_das_model_arith::root(3), 2);
    check("root 6", cfi_das_model_arith::root(6), 2);
    check("root 7", cfi_das_model_arith::root(7), 3);
    check("root 2^56", cfi_das_model_arith::root(longint'(1) << 56), longint'(1) << 28);
    check("root 2^56 - 1", cfi_das_model_arith::root((longint'(1) << 56) - 1), longint'(1) << 28);
    check("root 2^56 - 2^28 - 1", cfi_das_model_arith::root((longint'(1) << 56) - (longint'(1) << 28) - 1),
           (longint'(1) << 28) - 1);

    // stepping, rounding half up and the 28-bit wrap
    check("step 1 + 3 * 0.5", cfi_das_model_arith::step(32'h0001_0000, 32'h0800_0000, 3), 'h28000);
    check("step half up", cfi_das_model_arith::step(0, 1, 2048), 1);
    check("step below half", cfi_das_model_arith::step(0, 1, 2047), 0);
    check("step negative half", cfi_das_model_arith::step(0, 32'hFFFF_FFFF, 2048), 0);
    check("step negative", cfi_das_model_arith::step(0, 32'hFFFF_FFFF, 2049), -1);
    check("step wrap", cfi_das_model_arith::step(32'h07FF_FFFF, 32'h1000_0000, 1), -(longint'(1) << 27) + 65535);
    check("step reserved bits", cfi_das_model_arith::step(32'hF001_0000, 0, 5), 'h10000);
    check("phase step wrap", cfi_das_model_arith::step_psi(32'hFFFF_F000, 32'h1000, 1), 0);
    check("phase step", cfi_das_model_arith::step_psi(32'hFFFF_F000, 32'h1000, 2), 1);

    // half-width and reciprocal
    cfi_das_model_arith::recip(6 * 65536, 'h4000, 'h10000, h, gm, lead);
    check("recip 6 samples half-width", h, 6 * 65536);
    check("recip 6 samples", gm, 699050);
    check("recip 6 samples lead", lead, 18);
    cfi_das_model_arith::recip(-5 * 65536, 'h2000, 'h10000, h, gm, lead);
    check("recip negative range half-width", h, 65536);
    check("recip negative range takes h_min", gm, 1 << 20);
    check("recip h_min lead", lead, 16);
    cfi_das_model_arith::recip(longint'(1) << 40, 'hFFFF, 'h1000, h, gm, lead);
    check("recip clamps to 2^27 - 1", h, (longint'(1) << 27) - 1);
    check("recip clamp lead", lead, 26);

    // interpolation, exactly between two samples, and negative half
    check("interp between", cfi_das_model_arith::interp(100, 200, 'h8000), 9600);
    check("interp negative half", cfi_das_model_arith::interp(-100, -101, 'h8000), -6432);

    // phase
    check("phase quarter from rho", cfi_das_model_arith::phase((10 << 16) + 'h4000, 1 << 28, 0), 1 << 18);
    check("phase minus psi", cfi_das_model_arith::phase(10 << 16, 'h4000_0000, 5), (1 << 20) - 5);

    // rotation: none, an eighth, a quarter and three quarters of a cycle
    cfi_das_model_arith::rotate(64000, -32000, 0, x18, y18);
    check("rotate 0 x", x18, 421572);
    check("rotate 0 y", y18, -210780);
    cfi_das_model_arith::rotate(64000, 0, 1 << 17, x18, y18);
    check("rotate 45 x", x18, 298094);
    check("rotate 45 y", y18, 298098);
    cfi_das_model_arith::rotate(64000, 0, 1 << 18, x18, y18);
    check("rotate 90 x", x18, -4);
    check("rotate 90 y", y18, 421574);
    cfi_das_model_arith::rotate(64000, 0, 3 << 18, x18, y18);
    check("rotate 270 x", x18, 3);
    check("rotate 270 y", y18, -421574);

    // window interpolation and the aperture edge, H = 1 sample so u = D
    page = new();
    foreach (page.window[i]) page.window[i] = 17'h10000;
    page.window[1] = 17'd65378;
    page.window[20] = 17'd20228;
    page.window[21] = 17'd17321;
    hit = cfi_das_model_arith::weight(1024, 0, 65536, 1 << 20, 16, page, u, w);
    check("weight first segment", w, 65457);
    hit = cfi_das_model_arith::weight(-40000, 3000, 65536, 1 << 20, 16, page, u, w);
    check("weight segment 20", w, 17332);
    check("weight offset", u, 43000);
    hit = cfi_das_model_arith::weight(65535, 0, 65536, 1 << 20, 16, page, u, w);
    check_true("u just below 1 is inside", hit);
    hit = cfi_das_model_arith::weight(65536, 0, 65536, 1 << 20, 16, page, u, w);
    check_true("u at 1 is outside", !hit);

    // aperture edge at H = 3 samples, where Gm is rounded down and D = H still gives U = 2^16 - 1
    page.window[31] = 17'd5388;
    page.window[32] = 17'd5243;
    cfi_das_model_arith::recip(0, 0, 'h30000, h, gm, lead);
    check("recip 3 samples", gm, 699050);
    check("recip 3 samples lead", lead, 17);
    hit = cfi_das_model_arith::weight('h30000, 0, h, gm, lead, page, u, w);
    check_true("D = H = 3 samples is outside", !hit);
    check("D = H = 3 samples weight", w, 0);
    check("D = H = 3 samples offset", u, 65535);
    hit = cfi_das_model_arith::weight(-'h30000 + 5, 5, h, gm, lead, page, u, w);
    check_true("D = H = 3 samples below the centre is outside", !hit);
    hit = cfi_das_model_arith::weight('h2FFFF, 0, h, gm, lead, page, u, w);
    check_true("D = H - 1 at 3 samples is inside", hit);
    check("D = H - 1 at 3 samples offset", u, 65535);
    check("D = H - 1 at 3 samples weight", w, 5243);
    hit = cfi_das_model_arith::weight('h30001, 0, h, gm, lead, page, u, w);
    check_true("D = H + 1 at 3 samples is outside", !hit);
    cfi_das_model_arith::recip(0, 0, 'h50000, h, gm, lead);
    hit = cfi_das_model_arith::weight(7 * 65536, 2 * 65536, h, gm, lead, page, u, w);
    check_true("D = H = 5 samples is outside", !hit);
    hit = cfi_das_model_arith::weight(7 * 65536 - 1, 2 * 65536, h, gm, lead, page, u, w);
    check_true("D = H - 1 at 5 samples is inside", hit);
    check("D = H - 1 at 5 samples offset", u, 65535);

    // the same at H = 4 samples, where Gm is exact and U reaches 2^16 at D = H
    cfi_das_model_arith::recip(0, 0, 'h40000, h, gm, lead);
    check("recip 4 samples", gm, 1 << 20);
    hit = cfi_das_model_arith::weight('h40000, 0, h, gm, lead, page, u, w);
    check_true("D = H = 4 samples is outside", !hit);
    check("D = H = 4 samples offset", u, 65536);
    hit = cfi_das_model_arith::weight('h3FFFF, 0, h, gm, lead, page, u, w);
    check_true("D = H - 1 at 4 samples is inside", hit);
    check("D = H - 1 at 4 samples offset", u, 65535);
    check("D = H - 1 at 4 samples weight", w, 5243);

    // single channel at the focal point: the output is the record sample, gain removed
    cfg = single_cfg();
    record = ramp_record(64);
    check_sample("focal point, tau 10", cfg, single_page(10 << 16, 0, 0), record, 1007, -500);
    check_sample("tau 10.5", cfg, single_page((10 << 16) + 'h8000, 0, 0), record, 1057, -525);
    check_sample("tau 0", cfg, single_page(0, 0, 0), record, 7, 0);
    check_sample("tau just below 0", cfg, single_page(32'h0FFF_FFFF, 0, 0), record, 0, 0);
    check_sample("tau last legal", cfg, single_page((62 << 16) + 'hFFFF, 0, 0), record, 6307, -3150);
    check_sample("tau 63 outside", cfg, single_page(63 << 16, 0, 0), record, 0, 0);
    check_sample("psi quarter cycle", cfg, single_page(10 << 16, 32'h4000_0000, 0), record, -500, -1007);
    cfg.rho = 31'h1000_0000;
    check_sample("rho 1, tau 10.25", cfg, single_page((10 << 16) + 'h4000, 0, 0), record, 512, 1032);
    cfg.rho = '0;
    cfg.shift = 3;
    check_sample("shift 3", cfg, single_page(10 << 16, 0, 0), record, 126, -62);
    cfg.shift = 0;
    check_sample("u just below 1", cfg, single_page(10 << 16, 0, 28'(65535)), record, 1007, -500);
    check_sample("u at 1", cfg, single_page(10 << 16, 0, 28'(65536)), record, 0, 0);
    cfg.alpha = '0;
    cfg.half_width_min = 27'h003_0000;
    check_sample("D = H = 3 samples", cfg, single_page(10 << 16, 0, 28'h003_0000), record, 0, 0);
    check_sample("D = H - 1 at 3 samples", cfg, single_page(10 << 16, 0, 28'h002_FFFF), record, 1007, -500);
    cfg.alpha = 16'h2000;
    cfg.half_width_min = 27'h001_0000;
    cfg.mask = 64'h0;
    check_sample("masked", cfg, single_page(10 << 16, 0, 0), record, 0, 0);
    cfg.mask = '1;
    cfg.channels = 4;
    for (int n = 0; n < 64; n++) for (int c = 0; c < 4; c++) record.set(c, n, {16'd0, 16'd16000});
    check_sample("four channels saturate", cfg, single_page(10 << 16, 0, 0), record, 32767, 0, 1);
  endfunction

  // block sequences

  static function void tick(cfi_das_model model, int edges = 1);
    repeat (edges) model.end_edge();
  endfunction

  static function void write_ok(cfi_das_model model, string what, logic [15:0] addr, logic [31:0] data,
                                bit err = 0);
    check({what, " PSLVERR"}, longint'(model.write(addr, data, 4'hF)), longint'(err));
    tick(model);
    tick(model);
  endfunction

  static function void configure(cfi_das_model model, int channels, int samples, int lines, int depth, int page);
    write_ok(model, "channels", RegChannels, channels);
    write_ok(model, "samples", RegSamples, samples);
    write_ok(model, "lines", RegLines, lines);
    write_ok(model, "depth", RegDepth, depth);
    write_ok(model, "rho", RegRho, 0);
    write_ok(model, "shift", RegShift, 0);
    write_ok(model, "page", RegPage, page);
    write_ok(model, "mask lo", RegMaskLo, 1);
    write_ok(model, "mask hi", RegMaskHi, 0);
  endfunction

  // page p as single_page(10 samples), written through the windows
  static function void load_page(cfi_das_model model, int page);
    for (int c = 0; c < ChannelsMax; c++)
    for (int j = 0; j < 3; j++) write_ok(model, "position", 16'(RegPositionBase + 'h400 * page + 'h10 * c + 4 * j), 0);
    for (int i = 0; i < WindowEntries; i++)
    write_ok(model, "window", 16'(RegWindowBase + 'h100 * page + 4 * i), 'h10000);
    write_ok(model, "line page", RegLinePage, page);
    for (int e = 0; e < 2; e++)
    for (int f = 0; f < LineFields; f++)
    write_ok(model, "line", 16'(RegLineBase + 'h40 * e + 4 * f), f == int'(FieldT0) ? 10 << 16 : 0);
  endfunction

  static function logic [127:0] ramp_beat(int n);
    logic [31:0] word;
    word = {16'(-50 * n), 16'(100 * n + 7)};
    return {4{word}};
  endfunction

  // beats 0 .. count-1 of a firing of W beats at C = 4; returns the edge of the last
  static function void send(cfi_das_model model, int first, int count, logic [8:0] line = 0, bit group = 0);
    for (int b = first; b < first + count; b++) begin
      model.beat(ramp_beat(b), b == 0 ? {line, group, 1'b1} : 11'd0);
      tick(model);
    end
  endfunction

  static function int take_all(cfi_das_model model, output longint last_edge);
    string why;
    int taken;
    taken = 0;
    last_edge = -1;
    while (model.outputs_pending() > 0) begin
      logic [31:0] tdata;
      logic [1:0] tuser;
      logic tlast;
      tdata = model.expected[0].tdata;
      tuser = model.expected[0].tuser;
      tlast = model.expected[0].tlast;
      last_edge = model.cycle;
      if (!model.take(tdata, tuser, tlast, why)) failures++;
      tick(model);
      taken++;
    end
    return taken;
  endfunction

  static function longint read_exact(cfi_das_model model, logic [15:0] addr);
    logic [31:0] data;
    void'(model.read(addr, data));
    tick(model);
    tick(model);
    return longint'(data);
  endfunction

  static function void block_rules();
    cfi_das_model model;
    logic [31:0] iq;
    bit saturated;
    longint last_edge;
    longint write_edge;
    string why;
    int taken;

    // one firing end to end, with a commit that waits for the firing start
    model = new();
    tick(model, 3);
    check("ID", read_exact(model, RegId), 32'hDA50_0001);
    check("unmapped read PSLVERR", longint'(model.read(16'h0014, iq)), 1);
    tick(model, 2);
    configure(model, 4, 64, 1, 16, 0);
    load_page(model, 0);
    check("position read back", read_exact(model, 16'(RegLineBase + 4 * FieldT0)), 10 << 16);
    write_ok(model, "enable and commit", RegControl, 3);
    check("commit waits for the firing start", longint'(model.pending), 1);
    send(model, 0, 3, 0, 1);
    check("strayless start", model.counter(2), 0);
    check("applied at the firing start", longint'(model.active.channels), 4);
    send(model, 3, 61);
    check("firing complete", model.firings_complete, 1);
    check("outputs expected", model.outputs_pending(), 16);
    check("first output TUSER", longint'(model.expected[0].tuser), 3);
    cfi_das_model_arith::sample(model.active, model.pages[0], ramp_record(64), 0, 0, iq, saturated);
    check("first output data", longint'(model.expected[0].tdata), longint'(iq));
    check("first output value", longint'($signed(model.expected[0].tdata[15:0])), 1007);
    check("last output TLAST", longint'(model.expected[15].tlast), 1);

    // page 0 is named by the active set while enabled, then held by the firing until its last sample leaves
    write_ok(model, "page write while enabled", 16'(RegWindowBase + 4), 'h10000, 1);
    write_ok(model, "disable", RegControl, 0);
    write_ok(model, "page write while the firing holds it", 16'(RegWindowBase + 4), 'h10000, 1);
    while (model.outputs_pending() > 1) void'(take_all_one(model));
    check("write on the edge of the last sample", longint'(model.write(16'(RegWindowBase + 4), 'h10000, 4'hF)), 1);
    check_true("last sample matches", model.take(model.expected[0].tdata, model.expected[0].tuser,
                                                  model.expected[0].tlast, why));
    tick(model);
    check("write on the next edge", longint'(model.write(16'(RegWindowBase + 4), 'h10000, 4'hF)), 0);
    tick(model);
    check("firings done", model.counter(0), 1);
    check("stopped raised", read_exact(model, RegIrqStatus) & 3, 3);
    check("page refusals", model.pages_refused, 3);

    // interrupt lines follow IRQ_STATUS and IRQ_ENABLE
    write_ok(model, "irq enable", RegIrqEnable, 1);
    tick(model, LagMax + 2);
    check_true("done line high", model.irq_ok(1, 0));
    check_true("done line low is refused", !model.irq_ok(0, 0));
    check_true("error line high is refused", !model.irq_ok(1, 1));
    write_ok(model, "irq enable off", RegIrqEnable, 0);
    tick(model, LagMax + 2);
    check_true("done line low", model.irq_ok(0, 0));

    // a page word never written reads as anything
    check_true("unwritten page word", model.read_ok(16'(RegPositionBase + 'h400), 32'h1234, 0, why));
    tick(model);
    check_true("written page word", !model.read_ok(16'(RegPositionBase + 8), 32'h1234, 0, why));
    tick(model);

    // status and counters are accepted within the latency window only
    model.beat('0, 11'd0);
    tick(model);
    check_true("stray count 0 right after the event", model.read_ok(RegStrayBeats, 0, 0, why));
    check_true("stray count 1 right after the event", model.read_ok(RegStrayBeats, 1, 0, why));
    tick(model, LagMax + 2);
    check_true("stray count 0 long after the event is refused", !model.read_ok(RegStrayBeats, 0, 0, why));
    check_true("stray count 1 long after the event", model.read_ok(RegStrayBeats, 1, 0, why));
    tick(model);

    // counter event and clear on one edge count the event
    model.beat('0, 11'd0);
    void'(model.write(RegStrayBeats, 0, 4'h0));
    tick(model, LagMax + 3);
    check("clear and event on one edge", model.counter(2), 1);

    // illegal commit refused with PSLVERR, ENABLE unchanged
    write_ok(model, "illegal channels", RegChannels, 6);
    write_ok(model, "illegal commit", RegControl, 3, 1);
    check("enable unchanged", longint'(model.enable), 0);
    check("config raised", (read_exact(model, RegIrqStatus) >> IrqConfig) & 1, 1);
    write_ok(model, "channels", RegChannels, 4);

    // commit while disabled applies on the next edge
    write_ok(model, "depth 32", RegDepth, 32);
    check("commit write", longint'(model.write(RegControl, 2, 4'h1)), 0);
    tick(model);
    check("pending until the next edge", longint'(model.pending), 1);
    tick(model);
    check("applied while disabled", longint'(model.active.depth), 32);

    // a pending request made illegal by a shadow write is refused on the second edge after it
    write_ok(model, "enable and commit", RegControl, 3);
    write_edge = model.cycle;
    void'(model.write(RegSamples, 10, 4'hF));
    tick(model);
    tick(model);
    check("neither applied nor refused on the next edge", longint'(model.pending), 1);
    tick(model);
    check("refused on the second edge", longint'(model.pending), 0);
    check("refusals", model.commits_refused, 2);
    write_ok(model, "samples", RegSamples, 64);

    // a legal pending request is not applied by a firing start on the edge after a shadow write
    write_ok(model, "commit", RegControl, 3);
    void'(model.write(RegDepth, 16, 4'hF));
    tick(model);
    send(model, 0, 1);
    check("firing start after a shadow write keeps the old set", longint'(model.active.depth), 32);
    check("request still pending", longint'(model.pending), 1);

    // a firing start before the W-th beat drops the open firing and opens the next
    send(model, 1, 10);
    send(model, 0, 1);
    check("cut short counted", model.drops_cut_short, 1);
    check("pending applied at that firing start", longint'(model.active.depth), 16);
    send(model, 1, 63);
    check("second firing complete", model.firings_complete, 2);
    send(model, 5, 2);
    check("beats after the W-th are stray", model.counter(2), 3);
    taken = take_all(model, last_edge);
    check("second firing output", taken, 16);

    // a first line past the table drops the firing; its beats are discarded, not stray
    write_ok(model, "two lines", RegLines, 2);
    write_ok(model, "commit", RegControl, 3);
    send(model, 0, 1, 9'd511);
    send(model, 1, 63);
    check("first-line drop", model.drops_first_line, 1);
    check("discarded beats are not stray", model.counter(2), 3);
    check("nothing expected", model.outputs_pending(), 0);

    // a firing start that cuts a firing short and is itself dropped for its first line drops both
    send(model, 0, 5);
    send(model, 0, 1, 9'd511);
    check("both drops on one edge", model.firings_dropped, 4);
    send(model, 1, 63);
    tick(model, LagMax + 1);
    check("both drops counted", model.counter(1), 4);
    check("still no stray beats", model.counter(2), 3);

    // ENABLE cleared mid-firing drops it one edge after the write; the page is held through the edge after that
    send(model, 0, 5);
    check("open", longint'(model.receiving), 1);
    write_edge = model.cycle;
    check("disable", longint'(model.write(RegControl, 0, 4'hF)), 0);
    tick(model);
    model.beat(ramp_beat(5), 11'd0);
    tick(model);
    check("enable drop", model.drops_enable, 1);
    check("beat after the drop is stray", model.counter(2), 4);
    check("page held on the edge after the drop", longint'(model.write(16'(RegWindowBase + 4), 'h10000, 4'hF)), 1);
    tick(model);
    tick(model);
    check("page free two edges after the drop", longint'(model.write(16'(RegWindowBase + 4), 'h10000, 4'hF)), 0);
    tick(model);
    check("drops counted", model.counter(1), 5);

    // reset keeps the pages and clears the rest
    model.reset();
    tick(model);
    check("reset clears counters", model.counter(1), 0);
    check("reset keeps pages", read_exact(model, 16'(RegWindowBase + 4)), 'h10000);
    check("reset restores channels", read_exact(model, RegChannels), 64);
    check("every firing read written page words", model.undefined_firings, 0);
  endfunction

  static function bit take_all_one(cfi_das_model model);
    string why;
    bit ok;
    ok = model.take(model.expected[0].tdata, model.expected[0].tuser, model.expected[0].tlast, why);
    if (!ok) failures++;
    tick(model);
    return ok;
  endfunction

  static function int run();
    failures = 0;
    checks = 0;
    arithmetic();
    block_rules();
    $display("das model self-test: %0d checks, %0d failures", checks, failures);
    return failures;
  endfunction

endclass
