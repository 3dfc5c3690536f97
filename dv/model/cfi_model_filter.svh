class cfi_filter_model;

  int coef[cfi_pkg::CoefPages][cfi_pkg::BasisMax][cfi_pkg::EnsMax];

  // rounding shifts of c and y
  localparam int ProjShift = cfi_pkg::CoefFrac - cfi_pkg::ProjFrac;
  localparam int SubShift = cfi_pkg::ProjFrac + cfi_pkg::CoefFrac - cfi_pkg::FiltFrac;

  function new();
    foreach (coef[p, k, n]) coef[p][k][n] = 0;
  endfunction

  // floor((value + 2^(shift-1)) / 2^shift)
  static function cfi_wide_t round_shift(cfi_wide_t value, int shift);
    return (value + (cfi_wide_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  static function int sign_extend(longint value, int width);
    longint mask;
    mask = (longint'(1) <<< width) - 1;
    value = value & mask;
    if (value[width-1]) value = value - (longint'(1) <<< width);
    return int'(value);
  endfunction

  static function cfi_wide_t saturate(cfi_wide_t value, int width);
    cfi_wide_t high;
    high = (cfi_wide_t'(1) <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function void write_coef(int page, int k, int n, int value);
    coef[page][k][n] = sign_extend(value, cfi_pkg::CoefW);
  endfunction

  function longint project(int ensemble, int page, int k, int x[]);
    cfi_wide_t acc;
    acc = 0;
    for (int n = 0; n < ensemble; n++) acc += cfi_wide_t'(coef[page][k][n]) * cfi_wide_t'(x[n]);
    return longint'(saturate(round_shift(acc, ProjShift), cfi_pkg::ProjW));
  endfunction

  function void subtract(int ensemble, int order, int page, int x[], longint c[], ref int y[]);
    cfi_wide_t acc;
    y = new[ensemble];
    for (int n = 0; n < ensemble; n++) begin
      acc = cfi_wide_t'(x[n]) <<< (cfi_pkg::ProjFrac + cfi_pkg::CoefFrac);
      for (int k = 0; k <= order; k++) acc -= cfi_wide_t'(c[k]) * cfi_wide_t'(coef[page][k][n]);
      y[n] = int'(saturate(round_shift(acc, SubShift), cfi_pkg::FiltW));
    end
  endfunction

  function void run(int ensemble, int order, int page, int xi[], int xq[], ref int yi[], ref int yq[]);
    longint ci[], cq[];
    ci = new[order + 1];
    cq = new[order + 1];
    for (int k = 0; k <= order; k++) begin
      ci[k] = project(ensemble, page, k, xi);
      cq[k] = project(ensemble, page, k, xq);
    end
    subtract(ensemble, order, page, xi, ci, yi);
    subtract(ensemble, order, page, xq, cq, yq);
  endfunction

endclass
