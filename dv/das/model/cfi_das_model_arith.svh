class cfi_das_model_arith;

  // value modulo 2^width, read as two's complement
  static function longint wrap(longint value, int width);
    longint modulus;
    longint result;
    modulus = longint'(1) << width;
    result = value & (modulus - 1);
    if (result >= (modulus >>> 1)) result -= modulus;
    return result;
  endfunction

  static function longint coord(logic [31:0] word);
    return wrap(longint'(word[CoordW-1:0]), CoordW);
  endfunction

  // stepped coordinate, rounded half up to s11.16 and wrapped to 28 bits
  static function longint step(logic [31:0] base, logic [31:0] delta, int k);
    longint acc;
    acc = coord(base) * 4096 + longint'(k) * wrap(longint'(delta), StepW);
    return wrap((acc + 2048) >>> 12, CoordW);
  endfunction

  static function longint step_psi(logic [31:0] psi0, logic [31:0] psi_step, int k);
    longint psi32;
    psi32 = (longint'(psi0) + longint'(k) * longint'(psi_step)) & 64'hFFFF_FFFF;
    return psi32 >> 12;
  endfunction

  // half-width from the range, then its reciprocal mantissa and leading-one position
  static function void recip(longint r, longint alpha, longint hmin, output longint h, output longint gm,
                             output int lead);
    longint hn;
    h = (alpha * r) >>> 14;
    if (h < hmin) h = hmin;
    if (h > (longint'(1) << 27) - 1) h = (longint'(1) << 27) - 1;
    lead = 0;
    for (int b = 26; b >= 0; b--) begin
      if (h[b]) begin
        lead = b;
        break;
      end
    end
    hn = h << (26 - lead);
    gm = (longint'(1) << 46) / hn;
  endfunction

  // square root rounded to nearest, by digit recurrence
  static function longint root(longint q);
    longint rest;
    longint result;
    longint one;
    rest = q;
    result = 0;
    one = longint'(1) << 62;
    while (one > q) one = one >> 2;
    while (one != 0) begin
      if (rest >= result + one) begin
        rest = rest - result - one;
        result = (result >> 1) + one;
      end else begin
        result = result >> 1;
      end
      one = one >> 2;
    end
    if (rest > result) result++;
    return result;
  endfunction

  static function longint read_position(longint x, longint z, longint t, longint xc, longint zc);
    longint dx;
    longint dz;
    dx = x - xc;
    dz = z - zc;
    return t + root(dx * dx + dz * dz);
  endfunction

  static function longint interp(longint first, longint second, longint frac);
    return (first * 65536 + (second - first) * frac + 512) >>> 10;
  endfunction

  static function longint phase(longint tau, longint rho, longint psi20);
    return (((tau * rho) >>> 24) - psi20) & ((longint'(1) << PhaseW) - 1);
  endfunction

  static function void rotate(longint vi, longint vq, longint phi, output longint x18, output longint y18);
    longint x;
    longint y;
    longint z;
    longint xs;
    longint ys;

    // quadrant step
    case (phi >> 18)
      0: begin
        x = 4 * vi;
        y = 4 * vq;
      end
      1: begin
        x = -4 * vq;
        y = 4 * vi;
      end
      2: begin
        x = -4 * vi;
        y = -4 * vq;
      end
      default: begin
        x = 4 * vq;
        y = -4 * vi;
      end
    endcase
    z = 16 * (phi & ((longint'(1) << 18) - 1));

    // iterations
    for (int i = 0; i < CordicIters; i++) begin
      xs = x >>> i;
      ys = y >>> i;
      if (z >= 0) begin
        x = x - ys;
        y = y + xs;
        z = z - longint'(CordicAngle[i]);
      end else begin
        x = x + ys;
        y = y - xs;
        z = z + longint'(CordicAngle[i]);
      end
    end
    x18 = x;
    y18 = y;
  endfunction

  // window weight; returns 0 outside the aperture, which D compared with H decides, not U
  static function bit weight(longint sc, longint a, longint h, longint gm, int lead, cfi_das_model_page page,
                             output longint u, output longint w);
    longint distance;
    longint index;
    longint frac;
    longint lower;
    longint upper;
    distance = sc - a;
    if (distance < 0) distance = -distance;
    u = (distance * gm) >> (lead + 4);
    w = 0;
    if (distance >= h) return 0;
    index = u >> 11;
    frac = u & 2047;
    lower = longint'(page.window[index]);
    upper = longint'(page.window[index+1]);
    w = lower + (((upper - lower) * frac) >>> 11);
    return 1;
  endfunction

  static function longint contribution(longint part, longint w);
    return (part * w + 32768) >>> 16;
  endfunction

  static function longint scale(longint sum, int shift, output bit saturated);
    longint value;
    value = (sum * longint'(GainCorr) + (longint'(1) << (25 + shift))) >>> (26 + shift);
    saturated = 0;
    if (value > 32767) begin
      value = 32767;
      saturated = 1;
    end else if (value < -32768) begin
      value = -32768;
      saturated = 1;
    end
    return value;
  endfunction

  static function bit channel_enabled(cfi_das_cfg_t cfg, int c);
    return cfg.mask[c] && c < int'(cfg.channels);
  endfunction

  // stepped values and reciprocal of one focal point
  static function cfi_das_model_point_t point(cfi_das_cfg_t cfg, cfi_das_model_page page, int entry, int k);
    cfi_das_model_point_t p;
    p.x = step(page.line[entry][FieldX0], page.line[entry][FieldSx], k);
    p.z = step(page.line[entry][FieldZ0], page.line[entry][FieldSz], k);
    p.t = step(page.line[entry][FieldT0], page.line[entry][FieldTs], k);
    p.psi20 = step_psi(page.line[entry][FieldPsi0], page.line[entry][FieldPsiStep], k);
    p.a = step(page.line[entry][FieldA0], page.line[entry][FieldAs], k);
    p.r = step(page.line[entry][FieldR0], page.line[entry][FieldRs], k);
    recip(p.r, longint'(cfg.alpha), longint'(cfg.half_width_min), p.h, p.gm, p.lead);
    return p;
  endfunction

  static function cfi_das_model_channel_t channel_at(cfi_das_cfg_t cfg, cfi_das_model_page page,
                                                     cfi_das_model_record record, cfi_das_model_point_t p, int c);
    cfi_das_model_channel_t ch;
    logic [31:0] first;
    logic [31:0] second;
    ch = '{default: 0};
    ch.h = p.h;
    ch.gm = p.gm;
    ch.lead = p.lead;
    ch.tau = read_position(p.x, p.z, p.t, coord(page.x[c]), coord(page.z[c]));
    ch.base = ch.tau >>> 16;
    ch.frac = ch.tau & 16'hFFFF;
    ch.inside_record = ch.tau >= 0 && ch.base <= longint'(cfg.samples) - 2;
    ch.enabled = channel_enabled(cfg, c);
    ch.inside_aperture = weight(coord(page.s[c]), p.a, p.h, p.gm, p.lead, page, ch.u, ch.w);
    ch.offset = coord(page.s[c]) - p.a;
    ch.phi = phase(ch.tau, longint'(cfg.rho), p.psi20);
    ch.zero = !(ch.enabled && ch.inside_record && ch.inside_aperture);
    if (ch.zero) return ch;
    first = record.get(c, int'(ch.base));
    second = record.get(c, int'(ch.base) + 1);
    ch.vi = interp(longint'($signed(first[15:0])), longint'($signed(second[15:0])), ch.frac);
    ch.vq = interp(longint'($signed(first[31:16])), longint'($signed(second[31:16])), ch.frac);
    rotate(ch.vi, ch.vq, ch.phi, ch.x18, ch.y18);
    ch.oi = contribution(ch.x18, ch.w);
    ch.oq = contribution(ch.y18, ch.w);
    return ch;
  endfunction

  // channel c of line table entry entry at depth k
  static function cfi_das_model_channel_t channel(cfi_das_cfg_t cfg, cfi_das_model_page page,
                                                  cfi_das_model_record record, int entry, int k, int c);
    return channel_at(cfg, page, record, point(cfg, page, entry, k), c);
  endfunction

  static function void sample(cfi_das_cfg_t cfg, cfi_das_model_page page, cfi_das_model_record record, int entry,
                              int k, output logic [31:0] iq, output bit saturated);
    cfi_das_model_point_t p;
    cfi_das_model_channel_t ch;
    longint sum_i;
    longint sum_q;
    longint out_i;
    longint out_q;
    bit sat_i;
    bit sat_q;
    p = point(cfg, page, entry, k);
    sum_i = 0;
    sum_q = 0;
    for (int c = 0; c < ChannelsMax; c++) begin
      if (!channel_enabled(cfg, c)) continue;
      ch = channel_at(cfg, page, record, p, c);
      sum_i += ch.oi;
      sum_q += ch.oq;
    end
    out_i = scale(sum_i, int'(cfg.shift), sat_i);
    out_q = scale(sum_q, int'(cfg.shift), sat_q);
    iq = {out_q[15:0], out_i[15:0]};
    saturated = sat_i || sat_q;
  endfunction

  // a whole firing in output order
  static function void beamform(cfi_das_cfg_t cfg, cfi_das_model_page page, cfi_das_model_record record,
                                int first_line, bit group, ref cfi_das_model_out_t out[$], input int firing = 0);
    cfi_das_model_out_t beat;
    int lines;
    int depth;
    lines = int'(cfg.lines);
    depth = int'(cfg.depth);
    for (int k = 0; k < depth; k++) begin
      for (int m = 0; m < lines; m++) begin
        sample(cfg, page, record, first_line + m, k, beat.tdata, beat.saturated);
        beat.tuser = '0;
        if (k == 0 && m == 0) beat.tuser = {group, 1'b1};
        beat.tlast = k == depth - 1 && m == lines - 1;
        beat.firing = firing;
        beat.line = m;
        beat.depth = k;
        out.push_back(beat);
      end
    end
  endfunction

endclass
