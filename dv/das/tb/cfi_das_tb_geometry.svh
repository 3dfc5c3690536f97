typedef enum int {
  GeometryLinear,
  GeometrySteered,
  GeometryPhased,
  GeometryConvex,
  GeometryRandom
} cfi_das_tb_geometry_e;

typedef enum int {
  WindowRect,
  WindowHann,
  WindowHamming,
  WindowTukey,
  WindowTriangle,
  WindowRandom
} cfi_das_tb_window_e;

// one geometry page as software loads it
class cfi_das_tb_page;

  logic [CoordW-1:0] x[ChannelsMax];
  logic [CoordW-1:0] z[ChannelsMax];
  logic [CoordW-1:0] s[ChannelsMax];
  logic [WindowW-1:0] window[WindowEntries];

  // line table words by entry * 16 + field
  logic [31:0] words[int];

  cfi_das_tb_geometry_e kind;
  cfi_das_tb_window_e window_kind;
  string label;

  function new();
    kind = GeometryLinear;
    window_kind = WindowHann;
  endfunction

  function void set_line(int entry, logic [31:0] fields[LineFields]);
    for (int f = 0; f < LineFields; f++) words[entry*16+f] = fields[f];
  endfunction

endclass

class cfi_das_tb_geometry;

  static function real pi();
    return 3.14159265358979;
  endfunction

  static function void windows(cfi_das_tb_window_e kind, cfi_das_tb_page page);
    page.window_kind = kind;
    for (int i = 0; i < WindowEntries; i++) begin
      real u;
      real w;
      u = real'(i) / 32.0;
      case (kind)
        WindowRect: w = 1.0;
        WindowHann: w = 0.5 * (1.0 + $cos(pi() * u));
        WindowHamming: w = 0.54 + 0.46 * $cos(pi() * u);
        WindowTukey: w = u < 0.5 ? 1.0 : 0.5 * (1.0 + $cos(pi() * (u - 0.5) / 0.5));
        WindowTriangle: w = 1.0 - u;
        default: w = -1.0;
      endcase
      if (kind == WindowRandom) page.window[i] = WindowW'($urandom);
      else page.window[i] = WindowW'(cfi_das_tb_fixed::round_real(w * 65536.0));
    end
  endfunction

  // element positions of all 64 channels; pitch and radius in samples
  static function void elements(cfi_das_tb_geometry_e kind, int channels, cfi_das_tb_page page, real pitch = 1.0,
                                real radius = 100.0);
    real centre;
    page.kind = kind;
    centre = real'(channels - 1) / 2.0;
    for (int c = 0; c < ChannelsMax; c++) begin
      real offset;
      offset = (real'(c) - centre) * pitch;
      case (kind)
        GeometryConvex: begin
          real angle;
          angle = offset / radius;
          page.x[c] = cfi_das_tb_fixed::coord(radius * $sin(angle));
          page.z[c] = cfi_das_tb_fixed::coord(radius * ($cos(angle) - 1.0));
          page.s[c] = cfi_das_tb_fixed::coord(offset);
        end
        GeometryRandom: begin
          page.x[c] = cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-80.0, 80.0));
          page.z[c] = cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-20.0, 20.0));
          page.s[c] = cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-80.0, 80.0));
        end
        default: begin
          page.x[c] = cfi_das_tb_fixed::coord(offset);
          page.z[c] = '0;
          page.s[c] = page.x[c];
        end
      endcase
    end
  endfunction

  // Range reached at the last depth sample. The read position is about twice the range, and somewhat more
  // off axis, so a reach of N_in / 2.4 stays inside the record; fit above 1 lets the far end leave it.
  static function real range_step(int samples, int depth, real start, real fit);
    real reach;
    real step;
    reach = real'(samples - 2) / 2.4 * fit;
    step = (reach - start) / real'(depth > 1 ? depth - 1 : 1);
    if (step > 7.99) step = 7.99;
    if (step < 0.01) step = 0.01;
    return step;
  endfunction

  // Entries first .. first + count - 1 of one line kind. Angles in degrees. The transmit term is the range
  // along the line, and the reference phase follows the round trip so that the output sits near baseband.
  static function void line(cfi_das_tb_geometry_e kind, cfi_das_tb_page page, int entry, real rho, int samples,
                            int depth, real angle, real lateral, real radius = 100.0, real fit = 1.0);
    logic [31:0] fields[LineFields];
    real start;
    real step;
    real theta;
    real x0;
    real z0;
    real sx;
    real sz;
    real a0;
    real a_step;
    real r0;
    real r_step;
    start = cfi_das_tb_fixed::uniform(0.5, 2.0 + real'(samples) / 64.0);
    step = range_step(samples, depth, start, fit);
    theta = angle * pi() / 180.0;
    sx = step * $sin(theta);
    sz = step * $cos(theta);
    case (kind)
      GeometryConvex: begin
        x0 = (radius + start) * $sin(theta);
        z0 = radius * ($cos(theta) - 1.0) + start * $cos(theta);
        a0 = radius * theta;
        a_step = 0.0;
        r0 = start;
        r_step = step;
      end
      GeometryPhased: begin
        x0 = start * $sin(theta);
        z0 = start * $cos(theta);
        a0 = 0.0;
        a_step = 0.0;
        r0 = start;
        r_step = step;
      end
      default: begin
        x0 = lateral + start * $sin(theta);
        z0 = start * $cos(theta);
        a0 = x0;
        a_step = sx;
        r0 = z0;
        r_step = sz;
      end
    endcase
    fields[FieldX0] = 32'(cfi_das_tb_fixed::coord(x0));
    fields[FieldZ0] = 32'(cfi_das_tb_fixed::coord(z0));
    fields[FieldT0] = 32'(cfi_das_tb_fixed::coord(start));
    fields[FieldPsi0] = cfi_das_tb_fixed::cycles(2.0 * rho * start + cfi_das_tb_fixed::uniform(0.0, 1.0));
    fields[FieldA0] = 32'(cfi_das_tb_fixed::coord(a0));
    fields[FieldR0] = 32'(cfi_das_tb_fixed::coord(r0));
    fields[FieldSx] = cfi_das_tb_fixed::step(sx);
    fields[FieldSz] = cfi_das_tb_fixed::step(sz);
    fields[FieldTs] = cfi_das_tb_fixed::step(step);
    fields[FieldPsiStep] = cfi_das_tb_fixed::cycles(2.0 * rho * step);
    fields[FieldAs] = cfi_das_tb_fixed::step(a_step);
    fields[FieldRs] = cfi_das_tb_fixed::step(r_step);
    page.set_line(entry, fields);
  endfunction

  // any values in the coordinate range reachable from a record, random steps
  static function void random_line(cfi_das_tb_page page, int entry, int samples);
    logic [31:0] fields[LineFields];
    real span;
    span = real'(samples) / 2.0;
    fields[FieldX0] = 32'(cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-span, span)));
    fields[FieldZ0] = 32'(cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-8.0, span)));
    fields[FieldT0] = 32'(cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-8.0, span)));
    fields[FieldPsi0] = $urandom;
    fields[FieldA0] = 32'(cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-span, span)));
    fields[FieldR0] = 32'(cfi_das_tb_fixed::coord(cfi_das_tb_fixed::uniform(-4.0, span)));
    fields[FieldSx] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-1.0, 1.0));
    fields[FieldSz] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 2.0));
    fields[FieldTs] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 2.0));
    fields[FieldPsiStep] = $urandom;
    fields[FieldAs] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-1.0, 1.0));
    fields[FieldRs] = cfi_das_tb_fixed::step(cfi_das_tb_fixed::uniform(-0.5, 2.0));
    // reserved bits of the base words carry junk, which the block ignores
    fields[FieldX0][31:28] = 4'($urandom);
    fields[FieldT0][31:28] = 4'($urandom);
    page.set_line(entry, fields);
  endfunction

  // count lines from entry first, spread over the array or the sector
  static function void lines(cfi_das_tb_geometry_e kind, cfi_das_tb_page page, int first, int count, real rho,
                             int channels, int samples, int depth, real pitch = 1.0, real radius = 100.0,
                             real fit = 1.0, real sector = 45.0);
    real span;
    span = real'(channels - 1) * pitch;
    for (int m = 0; m < count; m++) begin
      real position;
      int entry;
      position = count == 1 ? 0.5 : real'(m) / real'(count - 1);
      entry = (first + m) % LineEntries;
      case (kind)
        GeometryLinear: line(kind, page, entry, rho, samples, depth, 0.0, (position - 0.5) * span, radius, fit);
        GeometrySteered:
        line(kind, page, entry, rho, samples, depth, cfi_das_tb_fixed::uniform(-20.0, 20.0),
             (position - 0.5) * span * 0.6, radius, fit);
        GeometryPhased: line(kind, page, entry, rho, samples, depth, (2.0 * position - 1.0) * sector, 0.0, radius,
                             fit);
        GeometryConvex:
        line(kind, page, entry, rho, samples, depth, (2.0 * position - 1.0) * sector, 0.0, radius, fit);
        default: random_line(page, entry, samples);
      endcase
    end
  endfunction

  static function longint round_to(longint value, longint unit);
    return value >= 0 ? (value + unit / 2) / unit * unit : -((-value + unit / 2) / unit * unit);
  endfunction

  // Puts the array coordinates, and the aperture centre and range of lines first .. first + count - 1, on one
  // grid of half the pitch (a multiple of 2^-5 sample). With ALPHA = 0.5 and h_min on the grid, offsets and
  // half-widths then meet exactly wherever an aperture edge falls inside the array. Returns the grid in units
  // of 2^-16 samples.
  static function longint edge_grid(cfi_das_tb_page page, int channels, int first, int count);
    longint grid;
    longint pitch;
    pitch = longint'($signed(page.s[1])) - longint'($signed(page.s[0]));
    if (pitch < 0) pitch = -pitch;
    grid = round_to(pitch / 2, 2048);
    if (grid < 2048) grid = 2048;
    for (int c = 0; c < ChannelsMax; c++) page.s[c] = CoordW'(longint'(2 * c - (channels - 1)) * grid);
    for (int m = 0; m < count; m++) begin
      int entry;
      longint range_step;
      entry = ((first + m) % LineEntries) * 16;
      page.words[entry+FieldA0] =
          32'(CoordW'(round_to(longint'($signed(page.words[entry+FieldA0][CoordW-1:0])), grid)));
      page.words[entry+FieldAs] = 32'(round_to(longint'($signed(page.words[entry+FieldAs])), grid * 4096));
      page.words[entry+FieldR0] =
          32'(CoordW'(round_to(longint'($signed(page.words[entry+FieldR0][CoordW-1:0])), 2 * grid)));
      range_step = round_to(longint'($signed(page.words[entry+FieldRs])), 2 * grid * 4096);
      if (range_step == 0) range_step = 2 * grid * 4096;
      page.words[entry+FieldRs] = 32'(range_step);
    end
    page.label = {page.label, $sformatf(" edge grid %0d/65536", grid)};
    return grid;
  endfunction

  // a whole page for a set: elements, window and the lines of the firings that use it
  static function cfi_das_tb_page physical(cfi_das_tb_geometry_e kind, cfi_das_cfg_t cfg, int first,
                                           cfi_das_tb_window_e window_kind, real fit = 1.0);
    cfi_das_tb_page page;
    real pitch;
    real radius;
    real rho;
    int channels;
    page = new();
    channels = int'(cfg.channels);
    rho = real'(cfg.rho) / 268435456.0;
    pitch = kind == GeometryPhased ? cfi_das_tb_fixed::uniform(0.25, 0.6) : cfi_das_tb_fixed::uniform(0.5, 1.5);
    radius = cfi_das_tb_fixed::uniform(40.0, 160.0);
    elements(kind, channels, page, pitch, radius);
    windows(window_kind, page);
    lines(kind, page, first, int'(cfg.lines), rho, channels, int'(cfg.samples), int'(cfg.depth), pitch, radius, fit,
          kind == GeometryConvex ? 30.0 : 45.0);
    page.label = $sformatf("%s pitch %.3f radius %.1f window %s fit %.2f", kind.name(), pitch, radius,
                           window_kind.name(), fit);
    return page;
  endfunction

endclass
