// one case for each finding of the design review that the block's top can show
class cfi_das_test_findings extends cfi_das_test_base;

  // Finding 1. Lines at 30 degrees on a convex array whose elements span 35 degrees either side, and at 45
  // degrees on a phased array, imaged at every depth. Every channel carries the same constant, so a depth
  // sample is zero only if no channel is inside both the aperture and its record.
  task aperture(cfi_das_tb_geometry_e kind);
    cfi_das_cfg_t cfg;
    cfi_das_tb_page page;
    cfi_das_tb_record record;
    int entries[$];
    int refused;
    int blank;
    real pitch;
    real radius;
    cfg = cfi_das_tb_cfg::fixed(kind == GeometryConvex ? 64 : 32, 512, 3, 96, kind == GeometryConvex ? 0 : 1);
    cfg.rho = 0;
    cfg.alpha = 16'h1000;
    pitch = kind == GeometryConvex ? 1.0 : 0.5;
    radius = real'(ChannelsMax - 1) * pitch / 2.0 / (35.0 * 3.14159265358979 / 180.0);
    page = new();
    cfi_das_tb_geometry::elements(kind, int'(cfg.channels), page, pitch, radius);
    cfi_das_tb_geometry::windows(WindowHann, page);
    cfi_das_tb_geometry::lines(kind, page, 0, 3, 0.0, int'(cfg.channels), int'(cfg.samples), int'(cfg.depth), pitch,
                               radius, 1.0, kind == GeometryConvex ? 30.0 : 45.0);
    entries = '{0, 1, 2};
    env.load_page(int'(cfg.page), page, ChannelsMax, entries, refused);
    if (refused != 0) error("finding 1: page writes refused");
    env.geometry_kind = kind;
    env.start_with(cfg);

    record = new(int'(cfg.channels), int'(cfg.samples));
    foreach (record.iq[i]) record.iq[i] = {16'sd0, 16'sd8000};
    env.scoreboard.keep = 1;
    env.scoreboard.kept.delete();
    env.send(cfi_das_tb_source::firing(record, 0, 1'b0));
    env.wait_drained();
    env.scoreboard.keep = 0;
    blank = 0;
    foreach (env.scoreboard.kept[i])
      if (env.scoreboard.kept[i] == '0) begin
        if (blank < 8)
          $display("finding 1: %s line %0d depth %0d is blank", kind.name(), i % 3, i / 3);
        blank++;
      end
    $display("finding 1: %s lines at -%0s, 0 and %0s degrees, %0d of %0d depth samples blank", kind.name(),
             kind == GeometryConvex ? "30" : "45", kind == GeometryConvex ? "30" : "45", blank,
             env.scoreboard.kept.size());
    if (env.scoreboard.kept.size() != 3 * int'(cfg.depth))
      error($sformatf("finding 1: %0d samples out, %0d expected", env.scoreboard.kept.size(), 3 * int'(cfg.depth)));
    if (blank != 0) error($sformatf("finding 1: %0d blank depth samples on %s lines", blank, kind.name()));
  endtask

  // Finding 2. Lower C into a half whose upper channels an earlier firing at C = 64 wrote at full scale.
  // The new firings carry zeros, so every sample must be exactly zero.
  task lower_channels();
    cfi_das_cfg_t wide;
    int order[$];
    int nonzero;
    wide = cfi_das_tb_cfg::fixed(64, 64, 2, 16);
    wide.mask = '1;
    load(wide, GeometryLinear, 0, WindowRect);
    env.start_with(wide);
    env.scoreboard.keep = 1;

    // halves 0, 1, 0, 1, 0: C = 16 lands on the first firing's half, C = 36 on it again
    order = '{64, 64, 16, 64, 36};
    foreach (order[i]) begin
      cfi_das_cfg_t cfg;
      cfg = wide;
      cfg.channels = ChannelsW'(order[i]);
      if (i > 0) begin
        env.wait_stream_idle();
        env.program_cfg(cfg);
        env.commit();
      end
      env.send_firing(cfg, 0, order[i] == 64 ? DataFullScale : DataZero, 1'b0);
    end
    env.wait_drained();
    nonzero = 0;
    foreach (env.scoreboard.kept[i]) begin
      int firing;
      firing = env.scoreboard.kept_firings[i];
      if (order[firing] != 64 && env.scoreboard.kept[i] != '0) nonzero++;
    end
    $display("finding 2: C lowered from 64 to 16 and to 36 into the same half, mask all ones: %0d nonzero samples of %0d",
             nonzero, 2 * cfi_das_tb_cfg::outputs(wide));
    if (env.scoreboard.firings_seen != 5) error($sformatf("finding 2: %0d firings out, 5 expected",
                                                          env.scoreboard.firings_seen));
    if (nonzero != 0) error($sformatf("finding 2: %0d samples carry channels at or above C", nonzero));
  endtask

  // Finding 2. C = 4 as the first firing after reset: only channels 0 to 3 and their positions are written,
  // the buffers start as they are. A zero record must give zero, and a random one the model's samples.
  task first_after_reset();
    cfi_das_cfg_t cfg;
    int nonzero;
    cfg = cfi_das_tb_cfg::fixed(4, 64, 2, 16);
    load(cfg, GeometryLinear, 0, WindowRect, 4);
    env.start_with(cfg);
    env.scoreboard.keep = 1;
    env.send_firing(cfg, 0, DataZero, 1'b0);
    send_firings(cfg, 2);
    env.wait_drained();
    nonzero = 0;
    foreach (env.scoreboard.kept[i])
      if (env.scoreboard.kept_firings[i] == 0 && env.scoreboard.kept[i] != '0) nonzero++;
    $display("finding 2: C = 4 first after reset, %0d nonzero samples of a zero record", nonzero);
    if (nonzero != 0) error($sformatf("finding 2: %0d samples of a zero record at C = 4 are not zero", nonzero));
    if (env.scoreboard.firings_seen != 3) error($sformatf("finding 2: %0d firings out, 3 expected",
                                                          env.scoreboard.firings_seen));
  endtask

  task body();
    string name;
    if (!$value$plusargs("case=%s", name)) name = "convex";
    env.sink.ready_percent = arg("ready", 100);
    case (name)
      "convex": aperture(GeometryConvex);
      "phased": aperture(GeometryPhased);
      "lower_channels": lower_channels();
      "first_after_reset": first_after_reset();
      default: error($sformatf("findings: no case %s", name));
    endcase
  endtask

endclass
