class cfi_est_model;

  localparam int InW = cfi_pkg::SumW;
  localparam int MantW = 16;
  // the code offset of 160 less 16 codes per octave of the sum unit, in units of 2^-8 code
  localparam int PowerOffset = 256 * (160 - 16 * int'(cfi_pkg::AcfFrac));

  int recip_table[129];
  int log2_table[65];
  int logn_table[64];
  int atan_table[129];
  int sqrt_table[129];

  static function int round_entry(real value);
    return int'($floor(value + 0.5));
  endfunction

  static function real log2(real value);
    return $ln(value) / $ln(2.0);
  endfunction

  function new();
    for (int i = 0; i <= 128; i++) begin
      recip_table[i] = round_entry(2.0 ** 17 / (1.0 + i / 128.0));
      atan_table[i] = round_entry(64.0 * (2048.0 / 3.14159265358979323846) * $atan(i / 128.0));
      sqrt_table[i] = round_entry(2.0 ** 15 * $sqrt(1.0 + (i / 128.0) ** 2));
    end
    for (int i = 0; i <= 64; i++) log2_table[i] = round_entry(4096.0 * log2(1.0 + i / 64.0));
    logn_table[0] = 0;
    for (int k = 1; k < 64; k++) logn_table[k] = round_entry(4096.0 * log2(real'(k)));
  endfunction

  static function int leading_zeros(cfi_wide_t value);
    for (int bit_index = InW - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) return InW - 1 - bit_index;
    end
    return InW;
  endfunction

  static function longint mantissa(cfi_wide_t value, int shift);
    return longint'((value <<< shift) >>> (InW - MantW));
  endfunction

  function longint recip(longint m);
    int i;
    longint f;
    i = int'(m >>> 8) - 128;
    f = m % 256;
    return recip_table[i] - (((longint'(recip_table[i]) - recip_table[i+1]) * f + 128) >>> 8);
  endfunction

  static function cfi_wide_t magnitude(cfi_wide_t value);
    return value < 0 ? -value : value;
  endfunction

  function void run(cfi_wide_t r0, cfi_wide_t r1_re, cfi_wide_t r1_im, int taps, int ensemble,
                    output int phase, output int power, output int variance);
    cfi_wide_t re, im, a_abs, b_abs, x, y;
    longint xm, ym, q, w, angle, unfolded;
    longint r, l, c, sq, mg, pr, rho, code;
    int n, n0, d, j, g, i, f;
    bit swap;

    // inputs as SumW-bit words
    r0 = r0 & ((cfi_wide_t'(1) <<< InW) - 1);
    re = (r1_re <<< (WideW - InW)) >>> (WideW - InW);
    im = (r1_im <<< (WideW - InW)) >>> (WideW - InW);

    // octant reduction and ratio
    a_abs = magnitude(re);
    b_abs = magnitude(im);
    swap = b_abs > a_abs;
    x = swap ? b_abs : a_abs;
    y = swap ? a_abs : b_abs;
    phase = 0;
    n = 0;
    xm = 0;
    j = 0;
    g = 0;
    if (x != 0) begin
      n = leading_zeros(x);
      xm = mantissa(x, n);
      ym = mantissa(y, n);
      q = (ym * recip(xm) + (longint'(1) <<< 15)) >>> 16;
      if (q > 65535) q = 65535;
      j = int'(q >>> 9);
      g = int'(q % 512);
      w = atan_table[j] + (((longint'(atan_table[j+1]) - atan_table[j]) * g + 256) >>> 9);
      angle = (w + 32) >>> 6;

      // unfold
      unfolded = swap ? 1024 - angle : angle;
      if (re < 0) unfolded = 2048 - unfolded;
      if (im < 0) unfolded = -unfolded;
      phase = int'(((unfolded + 2048) & 4095) - 2048);
    end

    // log power
    power = 0;
    n0 = 0;
    r = 0;
    if (r0 != 0) begin
      n0 = leading_zeros(r0);
      r = mantissa(r0, n0);
      i = int'(r >>> 9) - 64;
      f = int'(r % 512);
      l = log2_table[i] + (((longint'(log2_table[i+1]) - log2_table[i]) * f + 256) >>> 9);
      c = longint'(4096) * (InW - 1 - n0) + PowerOffset + l - logn_table[ensemble & 63]
          - logn_table[taps & 63];
      code = (c + 128) >>> 8;
      if (code < 1) code = 1;
      if (code > 1023) code = 1023;
      power = int'(code);
    end

    // variance
    variance = 0;
    if (r0 != 0 && x == 0) begin
      variance = 255;
    end else if (r0 != 0) begin
      sq = sqrt_table[j] + (((longint'(sqrt_table[j+1]) - sqrt_table[j]) * g + 256) >>> 9);
      mg = (xm * sq + (longint'(1) <<< 14)) >>> 15;
      pr = mg * recip(r);
      d = n - n0;
      if (d >= 0) begin
        rho = (15 + d >= 63) ? 0 : ((pr >>> (15 + d)) + 1) >>> 1;
        code = (255 * (65536 - rho) + (longint'(1) <<< 15)) >>> 16;
        if (code < 0) code = 0;
        if (code > 255) code = 255;
        variance = int'(code);
      end
    end
  endfunction

endclass
