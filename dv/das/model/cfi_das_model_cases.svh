// one channel-data case as das_cases writes it
class cfi_das_model_case;

  string name;
  cfi_das_cfg_t cfg;
  int first_line;
  bit group;
  cfi_das_model_page page;
  logic [127:0] beats[$];
  cfi_das_model_out_t expected[$];
  real double_i[$];
  real double_q[$];
  int point_line[$];
  int point_depth[$];
  int point_half[$];

  function new();
    page = new();
  endfunction

  // returns an empty string when the whole file was read
  function string load(string path);
    int fd;
    int code;
    int count;
    int index;
    int value[4];
    logic [31:0] word[12];
    string key;
    cfi_das_model_out_t beat;
    real re;
    real im;
    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open %s", path);
    cfg = CfgReset;
    forever begin
      code = $fscanf(fd, "%s", key);
      if (code != 1) begin
        $fclose(fd);
        return $sformatf("%s: ends before its end line", path);
      end
      case (key)
        "das_case", "generated": code = $fscanf(fd, "%s", key);
        "name": code = $fscanf(fd, "%s", name);
        "config": begin
          code = $fscanf(fd, "%d %d %d %d %h %h %h %d %d %h %h", value[0], value[1], value[2], value[3], word[0],
                         word[1], word[2], word[3], word[4], word[5], word[6]);
          if (code != 11) break;
          cfg.channels = value[0][ChannelsW-1:0];
          cfg.samples = value[1][SamplesW-1:0];
          cfg.lines = value[2][LinesW-1:0];
          cfg.depth = value[3][DepthW-1:0];
          cfg.rho = word[0][RhoW-1:0];
          cfg.alpha = word[1][AlphaW-1:0];
          cfg.half_width_min = word[2][HalfWidthW-1:0];
          cfg.shift = word[3][ShiftW-1:0];
          cfg.page = word[4][0];
          cfg.mask = {word[6], word[5]};
        end
        "firing": begin
          code = $fscanf(fd, "%d %d", first_line, value[0]);
          group = value[0][0];
        end
        "position": begin
          code = $fscanf(fd, "%d %h %h %h", index, word[0], word[1], word[2]);
          page.x[index] = word[0][CoordW-1:0];
          page.z[index] = word[1][CoordW-1:0];
          page.s[index] = word[2][CoordW-1:0];
        end
        "window": begin
          code = $fscanf(fd, "%d %h", index, word[0]);
          page.window[index] = word[0][WindowW-1:0];
        end
        "line": begin
          code = $fscanf(fd, "%d", index);
          for (int f = 0; f < LineFields; f++) code = $fscanf(fd, "%h", page.line[index][f]);
        end
        "beats": begin
          code = $fscanf(fd, "%d", count);
          for (int b = 0; b < count; b++) begin
            logic [127:0] data;
            code = $fscanf(fd, "%h", data);
            beats.push_back(data);
          end
        end
        "outputs": begin
          code = $fscanf(fd, "%d", count);
          for (int i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h %d %d %f %f", beat.tdata, value[0], value[1], re, im);
            beat.tuser = value[0][TuserOutW-1:0];
            beat.tlast = value[1][0];
            beat.saturated = 0;
            beat.firing = 0;
            beat.line = i % int'(cfg.lines);
            beat.depth = i / int'(cfg.lines);
            expected.push_back(beat);
            double_i.push_back(re);
            double_q.push_back(im);
          end
        end
        "points": code = $fscanf(fd, "%d", count);
        "point": begin
          code = $fscanf(fd, "%d %d %d", value[0], value[1], value[2]);
          point_line.push_back(value[0]);
          point_depth.push_back(value[1]);
          point_half.push_back(value[2]);
        end
        "end": begin
          $fclose(fd);
          if (beats.size() != int'(cfg.channels) * int'(cfg.samples) / BeatChannels)
            return $sformatf("%s: %0d beats for a firing of %0d", path, beats.size(),
                             int'(cfg.channels) * int'(cfg.samples) / BeatChannels);
          if (expected.size() != int'(cfg.lines) * int'(cfg.depth))
            return $sformatf("%s: %0d outputs for %0d", path, expected.size(), int'(cfg.lines) * int'(cfg.depth));
          return "";
        end
        default: begin
          $fclose(fd);
          return $sformatf("%s: unknown keyword %s", path, key);
        end
      endcase
      if (code < 1) break;
    end
    $fclose(fd);
    return $sformatf("%s: short line after %s", path, key);
  endfunction

  // error power against the double-precision output, relative to its power, in dB
  function real error_db(logic [31:0] tdata[$]);
    real error;
    real power;
    real di;
    real dq;
    error = 0.0;
    power = 0.0;
    foreach (tdata[i]) begin
      di = real'($signed(tdata[i][15:0])) - double_i[i];
      dq = real'($signed(tdata[i][31:16])) - double_q[i];
      error += di * di + dq * dq;
      power += double_i[i] * double_i[i] + double_q[i] * double_q[i];
    end
    if (power == 0.0) return error == 0.0 ? -1000.0 : 1000.0;
    if (error == 0.0) return -1000.0;
    return 10.0 * $log10(error / power);
  endfunction

  // line and depth of the largest |y| over depths depth-half .. depth+half of every line
  function void peak(logic [31:0] tdata[$], bit use_double, int depth, int half, output int at_line,
                     output int at_depth);
    real best;
    real level;
    real yi;
    real yq;
    int lines;
    lines = int'(cfg.lines);
    best = -1.0;
    at_line = -1;
    at_depth = -1;
    for (int k = depth - half; k <= depth + half; k++) begin
      if (k < 0 || k >= int'(cfg.depth)) continue;
      for (int m = 0; m < lines; m++) begin
        if (use_double) begin
          yi = double_i[k*lines+m];
          yq = double_q[k*lines+m];
        end else begin
          yi = real'($signed(tdata[k*lines+m][15:0]));
          yq = real'($signed(tdata[k*lines+m][31:16]));
        end
        level = yi * yi + yq * yq;
        if (level > best) begin
          best = level;
          at_line = m;
          at_depth = k;
        end
      end
    end
  endfunction

endclass
