// Every element at the origin and every focal point at one spot, so each channel reads the middle of its record
// on every issue, while the aperture range steps through the half-widths from h_min to the clamp. The sum then
// depends on the apodization weights alone: the window, the reciprocal of every half-width and the clamp.
class cfi_das_test_apod extends cfi_das_test_base;

  // One channel at D just below half the half-width, with h_min (α = 0) from the band of normalized half-widths
  // where the reciprocal's Newton estimate is furthest low, and a window that steps from 0 to its largest value
  // at u = 1/2. One LSB of Gm then moves U by one and the weight by 64 for some D, so the aperture centre sweeps
  // D through that band on every line. The record is a constant below half scale, so no sample saturates.
  task reciprocal();
    cfi_das_cfg_t cfg;
    cfi_das_tb_page page;
    int entries[$];
    int refused;
    real middle;
    cfg = cfi_das_tb_cfg::fixed(4, 64, 16, 512);
    cfg.rho = 0;
    cfg.alpha = 0;
    cfg.shift = 0;
    cfg.mask = 64'h1;
    middle = 16.0;
    page = new();
    page.kind = GeometryRandom;
    page.window_kind = WindowRandom;
    for (int c = 0; c < ChannelsMax; c++) begin
      page.x[c] = '0;
      page.z[c] = '0;
      page.s[c] = c == 0 ? 28'h002_017D : cfi_das_tb_fixed::coord(real'(c));
    end
    for (int i = 0; i < WindowEntries; i++) page.window[i] = i < 16 ? '0 : 17'h1_FFFF;
    for (int m = 0; m < 16; m++) begin
      logic [31:0] fields[LineFields];
      foreach (fields[f]) fields[f] = '0;
      fields[FieldZ0] = 32'(cfi_das_tb_fixed::coord(middle));
      fields[FieldT0] = 32'(cfi_das_tb_fixed::coord(middle));
      fields[FieldA0] = 32'(cfi_das_tb_fixed::coord(real'(m) * 0.009));
      fields[FieldAs] = cfi_das_tb_fixed::step(0.009 / 512.0);
      page.set_line(m, fields);
      entries.push_back(m);
    end
    env.load_page(0, page, 4, entries, refused);
    if (refused != 0) error("apod: page writes refused");
    env.window_kind = WindowRandom;
    env.write_reg(RegIrqEnable, 32'h3F);

    // h_min from the band, the worked value first
    for (int n = 0; n < arg("firings", 4); n++) begin
      cfi_das_tb_record record;
      cfg.half_width_min = n == 0 ? 27'h004_0403 : HalfWidthW'($urandom_range(32'h4_0401, 32'h4_23FF));
      env.wait_drained();
      env.disable_block();
      env.program_cfg(cfg);
      env.commit();
      env.enable();
      record = new(4, 64);
      foreach (record.iq[i]) record.iq[i] = {16'h0000, 16'h3C00};
      env.coverage.sample_cfg(cfg, GeometryRandom, WindowRandom);
      env.send(cfi_das_tb_source::firing(record, 0, 1'b0));
    end
    env.wait_drained();
    $display("apod: reciprocal band, %0d samples, %0d nonzero", env.scoreboard.beats_seen,
             env.scoreboard.nonzero_seen);
    if (env.scoreboard.nonzero_seen < env.scoreboard.beats_seen / 4)
      error("apod: too few samples carry a weight, so the band is not reached");
  endtask

  // One channel on the aperture edge. C = 4 with element c at x = s = c samples, one line straight down from
  // the origin (z0 = r0 = 4 samples, steps of half a sample) and α = 0, so that h = h_min at every depth. The
  // record is zero except channel 3 at I = 8000, and the aperture centre or channel 3's array coordinate puts
  // it at D = H - 1, H or H + 1 LSB. Each variant is a firing of 16 samples after a commit while disabled.
  task edge_tie();
    int widths[$];
    int centres[$];
    int coordinates[$];
    cfi_das_tb_window_e windows[$];
    int ties;
    int weighted;

    // h_min, aperture centre, s of channel 3, window
    widths = '{'h30000, 'h30000, 'h30000, 'h30000, 'h30000, 'h30000, 'h40000, 'h40000, 'h40000, 'h50000, 'h50000};
    centres = '{0, 0, 0, 0, 0, 'h60000, -'h10000, -'h10000 + 1, -'h10000 - 1, -'h20000, -'h20000 + 1};
    coordinates = '{'h30000, 'h30000, 'h2FFFF, 'h2FFFF, 'h30001, 'h30000, 'h30000, 'h30000, 'h30000, 'h30000,
                    'h30000};
    windows = '{WindowRect, WindowHamming, WindowRect, WindowHamming, WindowHamming, WindowHamming, WindowRect,
                WindowHamming, WindowRect, WindowHamming, WindowHamming};
    env.write_reg(RegIrqEnable, 32'h3F);
    ties = 0;
    weighted = 0;
    foreach (widths[v]) begin
      cfi_das_cfg_t cfg;
      cfi_das_tb_page page;
      cfi_das_tb_record record;
      logic [31:0] fields[LineFields];
      int entries[$];
      int refused;
      int distance;
      string what;
      cfg = cfi_das_tb_cfg::fixed(4, 64, 1, 16);
      cfg.rho = 0;
      cfg.alpha = 0;
      cfg.half_width_min = HalfWidthW'(widths[v]);
      cfg.shift = 0;
      cfg.mask = '1;
      page = new();
      for (int c = 0; c < ChannelsMax; c++) begin
        page.x[c] = c < 4 ? cfi_das_tb_fixed::coord(real'(c)) : cfi_das_tb_fixed::coord(500.0);
        page.z[c] = '0;
        page.s[c] = page.x[c];
      end
      page.s[3] = CoordW'(coordinates[v]);
      cfi_das_tb_geometry::windows(windows[v], page);
      foreach (fields[f]) fields[f] = '0;
      fields[FieldZ0] = 32'h0004_0000;
      fields[FieldR0] = 32'h0004_0000;
      fields[FieldA0] = 32'(CoordW'(centres[v]));
      fields[FieldSz] = cfi_das_tb_fixed::step(0.5);
      fields[FieldTs] = cfi_das_tb_fixed::step(0.5);
      fields[FieldRs] = cfi_das_tb_fixed::step(0.5);
      page.set_line(0, fields);
      entries = '{0};
      distance = coordinates[v] - centres[v];
      if (distance < 0) distance = -distance;
      what = $sformatf("H %05h D %05h (H %s) %s window", widths[v], distance,
                       distance == widths[v] ? "exactly" : distance < widths[v] ? "- 1" : "+ 1",
                       windows[v] == WindowRect ? "rectangular" : "Hamming");

      env.wait_drained();
      env.disable_block();
      env.load_page(0, page, ChannelsMax, entries, refused);
      if (refused != 0) error($sformatf("apod edge: %0d page writes refused", refused));
      env.window_kind = windows[v];
      env.program_cfg(cfg);
      env.commit();
      env.enable();

      record = new(4, 64);
      foreach (record.iq[i]) record.iq[i] = i % 4 == 3 ? {16'd0, 16'd8000} : '0;
      env.coverage.sample_cfg(cfg, GeometryLinear, windows[v]);
      ties += env.coverage.sample_edges(cfg, page, 0);
      env.scoreboard.keep = 1;
      env.scoreboard.kept.delete();
      env.scoreboard.kept_firings.delete();
      env.send(cfi_das_tb_source::firing(record, 0, 1'b0));
      env.wait_drained();
      env.scoreboard.keep = 0;

      // each sample against the model's weight for channel 3, and directly against 8000 times that weight
      if (env.scoreboard.kept.size() != 16)
        error($sformatf("apod edge %s: %0d samples out, 16 expected", what, env.scoreboard.kept.size()));
      foreach (env.scoreboard.kept[k]) begin
        cfi_das_model_point_t point;
        logic [31:0] seen;
        longint u;
        longint w;
        bit admitted;
        int expected_i;
        int seen_i;
        int seen_q;
        point = cfi_das_model_arith::point(cfg, env.model.pages[0], 0, k);
        admitted = cfi_das_model_arith::weight(longint'($signed(page.s[3])), point.a, point.h, point.gm, point.lead,
                                             env.model.pages[0], u, w);
        seen = env.scoreboard.kept[k];
        seen_i = int'($signed(seen[15:0]));
        seen_q = int'($signed(seen[31:16]));
        if (admitted != (distance < widths[v]))
          error($sformatf("apod edge %s: the model puts channel 3 %s the aperture at depth %0d", what,
                          admitted ? "inside" : "outside", k));
        if (!admitted) begin
          if (seen !== '0)
            error($sformatf("apod edge %s: depth %0d is %08h, expected zero", what, k, seen));
        end else begin
          expected_i = cfi_das_tb_fixed::round_real(8000.0 * real'(w) / 65536.0);
          if (w == 0 || seen_i - expected_i > 2 || expected_i - seen_i > 2 || seen_q > 2 || seen_q < -2)
            error($sformatf("apod edge %s: depth %0d is (%0d, %0d), expected about (%0d, 0) from weight %0d", what, k,
                            seen_i, seen_q, expected_i, w));
          else weighted++;
        end
      end
      $display("apod edge: %s, samples %08h to %08h", what, env.scoreboard.kept.size() > 0 ? env.scoreboard.kept[0] : 0,
               env.scoreboard.kept.size() > 0 ? env.scoreboard.kept[$] : 0);
    end
    $display("apod edge: %0d ties at the port, %0d weighted samples one LSB inside", ties, weighted);
    if (ties != 16 * 5) error($sformatf("apod edge: %0d ties, %0d arranged", ties, 16 * 5));
    if (weighted != 16 * 4) error($sformatf("apod edge: %0d weighted samples one LSB inside, %0d expected", weighted,
                                            16 * 4));
  endtask

  task body();
    cfi_das_cfg_t cfg;
    cfi_das_tb_page page;
    cfi_das_tb_record record;
    int entries[$];
    int refused;
    real middle;
    if ($test$plusargs("reciprocal")) begin
      reciprocal();
      return;
    end
    if ($test$plusargs("edge_tie")) begin
      edge_tie();
      return;
    end
    cfg = cfi_das_tb_cfg::fixed(arg("channels", 64), arg("samples", 256), 16, arg("depth", 512));
    cfg.rho = 0;
    cfg.alpha = AlphaW'(arg("alpha", 16'h4000));
    cfg.half_width_min = HalfWidthMin;
    cfg.shift = 6;
    middle = real'(cfg.samples) / 4.0;
    page = new();
    page.kind = GeometryRandom;
    for (int c = 0; c < ChannelsMax; c++) begin
      page.x[c] = '0;
      page.z[c] = '0;
      page.s[c] = cfi_das_tb_fixed::coord(real'(c % 2 ? 1 : -1) * $pow(2.0, cfi_das_tb_fixed::uniform(-5.0, 11.0)));
    end
    cfi_das_tb_geometry::windows(cfi_das_tb_window_e'(arg("window", WindowHann)), page);

    // line m steps the range over its own span of powers of two, so the sixteen lines cover 2^-4 to 2^11
    for (int m = 0; m < 16; m++) begin
      logic [31:0] fields[LineFields];
      real low;
      real high;
      low = $pow(2.0, real'(m) - 4.0);
      high = $pow(2.0, real'(m) - 3.0);
      fields[FieldX0] = '0;
      fields[FieldZ0] = 32'(cfi_das_tb_fixed::coord(middle));
      fields[FieldT0] = 32'(cfi_das_tb_fixed::coord(middle));
      fields[FieldPsi0] = '0;
      fields[FieldA0] = '0;
      fields[FieldR0] = 32'(cfi_das_tb_fixed::coord(low));
      fields[FieldSx] = '0;
      fields[FieldSz] = '0;
      fields[FieldTs] = '0;
      fields[FieldPsiStep] = '0;
      fields[FieldAs] = '0;
      fields[FieldRs] = cfi_das_tb_fixed::step((high - low) / real'(cfg.depth) + cfi_das_tb_fixed::uniform(0.0, 1.0e-4));
      page.set_line(m, fields);
      entries.push_back(m);
    end
    env.load_page(0, page, ChannelsMax, entries, refused);
    if (refused != 0) error("apod: page writes refused");
    env.window_kind = page.window_kind;
    env.start_with(cfg);

    // each channel a constant of its own
    repeat (arg("firings", 2)) begin
      int values[ChannelsMax];
      int channels;
      int samples;
      channels = int'(cfg.channels);
      samples = int'(cfg.samples);
      record = new(channels, samples);
      foreach (values[c]) values[c] = $urandom_range(2000, 30000);
      for (int n = 0; n < samples; n++)
        for (int c = 0; c < channels; c++) begin
          logic [15:0] quadrature;
          quadrature = 16'($urandom_range(0, 4000));
          record.iq[n*channels+c] = {quadrature, 16'(values[c])};
        end
      env.coverage.sample_cfg(cfg, GeometryRandom, page.window_kind);
      env.send(cfi_das_tb_source::firing(record, 0, 1'b0));
    end
    env.wait_drained();
    $display("apod: %0d samples over 16 lines of ranges 2^-4 to 2^12 samples, %0d nonzero", env.scoreboard.beats_seen,
             env.scoreboard.nonzero_seen);
    if (env.scoreboard.nonzero_seen < env.scoreboard.beats_seen / 2)
      error("apod: fewer than half the samples carry a weight, so the sweep checks little");
  endtask

endclass
