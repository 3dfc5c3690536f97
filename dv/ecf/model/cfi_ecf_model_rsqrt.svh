class cfi_ecf_rsqrt_model;

  static longint seed_table[193];
  static bit seed_ready = 0;

  static function void make_table();
    for (int i = 0; i <= 192; i++) seed_table[i] = longint'($floor(134217728.0 / $sqrt(real'(i + 64)) + 0.5));
    seed_ready = 1;
  endfunction

  // x^(-1/2) ~ mant * 2^exp for 0 <= x < 2^78, mant in [2^25, 2^26); x = 0 gives 0 and 0
  static function void rsqrt(cfi_ecf_wide_t x, output longint mant, output int exp);
    int k;
    int index;
    cfi_ecf_wide_t scaled;
    cfi_ecf_wide_t frac;
    cfi_ecf_wide_t seed;
    cfi_ecf_wide_t square;
    cfi_ecf_wide_t product;
    cfi_ecf_wide_t step;
    cfi_ecf_wide_t value;
    if (!seed_ready) make_table();
    mant = 0;
    exp = 0;
    if (x <= 0) return;
    k = (cfi_ecf_bit_length(x) - 1) / 2;
    scaled = cfi_ecf_floor_shift(x, 2 * k - 30);
    index = int'(scaled >>> 24) - 64;
    frac = (scaled >>> 8) & 'hFFFF;
    seed = seed_table[index] -
        cfi_ecf_round_shift(cfi_ecf_wide_t'(seed_table[index] - seed_table[index+1]) * frac, 16);
    square = cfi_ecf_round_shift(seed * seed, 20);
    product = cfi_ecf_round_shift(scaled * square, 30);
    step = (cfi_ecf_wide_t'(3) <<< 28) - product;
    value = cfi_ecf_round_shift(seed * step, 27);
    if (value < (cfi_ecf_wide_t'(1) <<< 25)) value = cfi_ecf_wide_t'(1) <<< 25;
    if (value > (cfi_ecf_wide_t'(1) <<< 26) - 1) value = (cfi_ecf_wide_t'(1) <<< 26) - 1;
    mant = longint'(value);
    exp = -26 - k;
  endfunction

endclass
