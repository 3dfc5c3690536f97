// A case firing from the NumPy generator: its bit-exact samples and the model both against the port, the
// error power against the double-precision beamformer, and the envelope peak of every point target.
class cfi_das_test_accuracy extends cfi_das_test_base;

  localparam real TargetDb = -60.0;

  string name;
  cfi_das_cfg_t cfg;
  int first_line;
  bit group;
  cfi_das_tb_page page;
  logic [127:0] beats[$];
  logic [31:0] exact[$];
  real ideal_i[$];
  real ideal_q[$];
  int point_line[$];
  int point_depth[$];
  int point_half[$];

  function bit read_case(string path);
    int fd;
    string word;
    int version;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("accuracy: cannot open %s", path));
      return 0;
    end
    page = new();
    page.kind = GeometryRandom;
    cfg = CfgReset;
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        error($sformatf("accuracy: %s ends without its end line", path));
        $fclose(fd);
        return 0;
      end
      case (word)
        "das_case": void'($fscanf(fd, "%d", version));
        "generated": void'($fgets(word, fd));
        "name": void'($fscanf(fd, "%s", name));
        "config": begin
          int channels, samples, lines, depth, shift, page_index;
          logic [31:0] rho, alpha, half_width, mask_lo, mask_hi;
          void'($fscanf(fd, "%d %d %d %d %h %h %h %d %d %h %h", channels, samples, lines, depth, rho, alpha,
                        half_width, shift, page_index, mask_lo, mask_hi));
          cfg.channels = ChannelsW'(channels);
          cfg.samples = SamplesW'(samples);
          cfg.lines = LinesW'(lines);
          cfg.depth = DepthW'(depth);
          cfg.rho = RhoW'(rho);
          cfg.alpha = AlphaW'(alpha);
          cfg.half_width_min = HalfWidthW'(half_width);
          cfg.shift = ShiftW'(shift);
          cfg.page = 1'(page_index);
          cfg.mask = {mask_hi, mask_lo};
        end
        "firing": begin
          int group_bit;
          void'($fscanf(fd, "%d %d", first_line, group_bit));
          group = 1'(group_bit);
        end
        "position": begin
          int c;
          logic [31:0] x, z, s;
          void'($fscanf(fd, "%d %h %h %h", c, x, z, s));
          page.x[c] = x[27:0];
          page.z[c] = z[27:0];
          page.s[c] = s[27:0];
        end
        "window": begin
          int i;
          logic [31:0] value;
          void'($fscanf(fd, "%d %h", i, value));
          page.window[i] = value[16:0];
        end
        "line": begin
          int entry;
          logic [31:0] fields[LineFields];
          void'($fscanf(fd, "%d", entry));
          for (int f = 0; f < LineFields; f++) void'($fscanf(fd, "%h", fields[f]));
          page.set_line(entry, fields);
        end
        "beats": begin
          void'($fscanf(fd, "%d", count));
          for (int n = 0; n < count; n++) begin
            logic [127:0] tdata;
            void'($fscanf(fd, "%h", tdata));
            beats.push_back(tdata);
          end
        end
        "outputs": begin
          void'($fscanf(fd, "%d", count));
          for (int n = 0; n < count; n++) begin
            logic [31:0] tdata;
            int tuser, tlast;
            real value_i, value_q;
            void'($fscanf(fd, "%h %d %d %f %f", tdata, tuser, tlast, value_i, value_q));
            exact.push_back(tdata);
            ideal_i.push_back(value_i);
            ideal_q.push_back(value_q);
          end
        end
        "points": void'($fscanf(fd, "%d", count));
        "point": begin
          int line, depth, half;
          void'($fscanf(fd, "%d %d %d", line, depth, half));
          point_line.push_back(line);
          point_depth.push_back(depth);
          point_half.push_back(half);
        end
        "end": begin
          $fclose(fd);
          return 1;
        end
        default: begin
          error($sformatf("accuracy: %s has an unknown keyword %s", path, word));
          $fclose(fd);
          return 0;
        end
      endcase
    end
  endfunction

  function real magnitude(logic [31:0] sample);
    real i;
    real q;
    i = real'($signed(sample[15:0]));
    q = real'($signed(sample[31:16]));
    return $sqrt(i * i + q * q);
  endfunction

  task body();
    string path;
    cfi_das_tb_item item;
    int entries[$];
    int refused;
    int lines;
    int total;
    int exact_misses;
    real error_power;
    real signal_power;
    real ratio_db;
    if (!$value$plusargs("case=%s", path)) begin
      error("accuracy: no +case file");
      return;
    end
    if (!read_case(path)) return;
    total = cfi_das_tb_cfg::outputs(cfg);
    lines = int'(cfg.lines);
    if (beats.size() != cfi_das_tb_cfg::beats(cfg) || exact.size() != total) begin
      error($sformatf("accuracy: %s has %0d beats and %0d outputs, %s", name, beats.size(), exact.size(),
                      cfi_das_tb_cfg::text(cfg)));
      return;
    end
    $display("accuracy: case %s, %s, first line %0d, %0d point targets", name, cfi_das_tb_cfg::text(cfg),
             first_line, point_line.size());

    // the page, the set and the firing as the case gives them
    for (int m = 0; m < lines; m++) entries.push_back(first_line + m);
    env.load_page(int'(cfg.page), page, ChannelsMax, entries, refused);
    if (refused != 0) error($sformatf("accuracy: %0d page writes refused", refused));
    env.start_with(cfg);
    item = new();
    foreach (beats[n]) begin
      cfi_das_tb_beat_t beat;
      beat.tdata = beats[n];
      beat.tuser = n == 0 ? {9'(first_line), group, 1'b1} : '0;
      beat.first = n == 0;
      beat.last = n == beats.size() - 1;
      item.beats.push_back(beat);
    end
    env.coverage.sample_cfg(cfg, GeometryRandom, WindowRandom);
    env.scoreboard.keep = 1;
    env.send(item);
    env.wait_drained();
    if (env.scoreboard.kept.size() != total) begin
      error($sformatf("accuracy: %s: %0d samples out, %0d expected", name, env.scoreboard.kept.size(), total));
      return;
    end

    // bit-exact against the generator's own fixed-point beamformer, and the error power
    exact_misses = 0;
    error_power = 0.0;
    signal_power = 0.0;
    for (int n = 0; n < total; n++) begin
      real di;
      real dq;
      if (env.scoreboard.kept[n] !== exact[n]) begin
        if (exact_misses < 10)
          error($sformatf("accuracy: %s sample %0d (line %0d, depth %0d): port %08h, generator %08h", name, n,
                          n % lines, n / lines, env.scoreboard.kept[n], exact[n]));
        exact_misses++;
      end
      di = real'($signed(env.scoreboard.kept[n][15:0])) - ideal_i[n];
      dq = real'($signed(env.scoreboard.kept[n][31:16])) - ideal_q[n];
      error_power += di * di + dq * dq;
      signal_power += ideal_i[n] * ideal_i[n] + ideal_q[n] * ideal_q[n];
    end
    if (exact_misses > 0) error($sformatf("accuracy: %s: %0d samples differ from the generator's bit-exact ones",
                                          name, exact_misses));
    if (signal_power <= 0.0) begin
      error($sformatf("accuracy: %s: the double-precision output is zero", name));
      return;
    end
    ratio_db = error_power > 0.0 ? 10.0 * $log10(error_power / signal_power) : -400.0;
    $display("accuracy: %s: error power %.1f dB relative to the double-precision output, target %.0f dB", name,
             ratio_db, TargetDb);
    if (ratio_db > TargetDb)
      error($sformatf("accuracy: %s misses: error power %.1f dB, target %.0f dB", name, ratio_db, TargetDb));

    // every point target peaks where the double-precision output does, and is imaged
    foreach (point_line[p]) begin
      int best_line;
      int best_depth;
      real best;
      real ideal;
      best = -1.0;
      for (int k = point_depth[p] - point_half[p]; k <= point_depth[p] + point_half[p]; k++) begin
        if (k < 0 || k >= int'(cfg.depth)) continue;
        for (int m = 0; m < lines; m++) begin
          real value;
          value = magnitude(env.scoreboard.kept[k*lines+m]);
          if (value > best) begin
            best = value;
            best_line = m;
            best_depth = k;
          end
        end
      end
      ideal = $sqrt(ideal_i[point_depth[p]*lines+point_line[p]] ** 2 +
                    ideal_q[point_depth[p]*lines+point_line[p]] ** 2);
      $display("accuracy: %s point %0d at line %0d depth %0d: port peak at line %0d depth %0d, %.1f against %.1f",
               name, p, point_line[p], point_depth[p], best_line, best_depth, best, ideal);
      if (best_line != point_line[p] || best_depth != point_depth[p])
        error($sformatf("accuracy: %s point %0d peaks at line %0d depth %0d, not line %0d depth %0d", name, p,
                        best_line, best_depth, point_line[p], point_depth[p]));
      if (best < 0.5 * ideal || best == 0.0)
        error($sformatf("accuracy: %s point %0d not imaged: %.1f against %.1f", name, p, best, ideal));
    end
  endtask

endclass
