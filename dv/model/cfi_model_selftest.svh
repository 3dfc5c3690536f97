class cfi_model_selftest;

  static int failures;

  static function void check_wide(string what, cfi_wide_t seen, cfi_wide_t expected);
    if (seen !== expected) begin
      failures++;
      $error("model self-test: %s is %0d, expected %0d", what, seen, expected);
    end
  endfunction

  static function void check_int(string what, longint seen, longint expected);
    if (seen !== expected) begin
      failures++;
      $error("model self-test: %s is %0d, expected %0d", what, seen, expected);
    end
  endfunction

  static function void check_ints(string what, int seen[], int expected[]);
    check_int({what, " length"}, seen.size(), expected.size());
    foreach (expected[n]) if (n < seen.size()) check_int($sformatf("%s[%0d]", what, n), seen[n], expected[n]);
  endfunction

  static function void load(cfi_filter_model filter, int k, int values[]);
    foreach (values[n]) filter.write_coef(0, k, n, values[n]);
  endfunction

  static function void filter_vectors();
    cfi_filter_model filter;
    int yi[];
    int yq[];
    int same[];

    // a mean removal, exact: c = 5.5 LSB, y = x - 2.75 LSB
    filter = new();
    load(filter, 0, '{1 << 29, 1 << 29, 1 << 29, 1 << 29});
    check_int("mean c", filter.project(4, 0, 0, '{1, 2, 3, 5}), 360448);
    filter.run(4, 0, 0, '{1, 2, 3, 5}, '{0, 0, 0, 0}, yi, yq);
    check_ints("mean yi", yi, '{-7168, -3072, 1024, 9216});
    check_ints("mean yq", yq, '{0, 0, 0, 0});

    // ties of both roundings, which go up
    filter = new();
    load(filter, 0, '{1 << 30, 1 << 17, -(1 << 17), (1 << 17) + 1});
    load(filter, 1, '{1 << 13, 0, 0, 0});
    load(filter, 2, '{-(1 << 13) - 1, 0, 0, 0});
    check_int("tie c0 I", filter.project(4, 0, 0, '{1, 0, 0, 0}), 65536);
    check_int("tie c1 I", filter.project(4, 0, 1, '{1, 0, 0, 0}), 1);
    check_int("tie c2 I", filter.project(4, 0, 2, '{1, 0, 0, 0}), -1);
    check_int("tie c0 Q", filter.project(4, 0, 0, '{-1, 0, 0, 0}), -65536);
    check_int("tie c1 Q", filter.project(4, 0, 1, '{-1, 0, 0, 0}), 0);
    check_int("tie c2 Q", filter.project(4, 0, 2, '{-1, 0, 0, 0}), 1);
    filter.run(4, 2, 0, '{1, 0, 0, 0}, '{-1, 0, 0, 0}, yi, yq);
    check_ints("tie yi", yi, '{0, 0, 1, -1});
    check_ints("tie yq", yq, '{0, 1, 0, 1});

    // a basis far from unit norm drives c and y into saturation
    filter = new();
    same = new[32];
    foreach (same[n]) same[n] = 32'h7FFF_FFFF;
    load(filter, 0, same);
    foreach (same[n]) same[n] = 32767;
    check_int("saturated c high", filter.project(32, 0, 0, same), (longint'(1) <<< 34) - 1);
    filter.run(32, 0, 0, same, same, yi, yq);
    check_int("saturated y low", yi[31], -(1 << 30));
    foreach (same[n]) same[n] = -32768;
    check_int("saturated c low", filter.project(32, 0, 0, same), -(longint'(1) <<< 34));
    filter.run(32, 0, 0, same, same, yi, yq);
    check_int("saturated y high", yq[0], (1 << 30) - 1);
  endfunction

  static function void acf_vectors();
    cfi_wide_t r0;
    cfi_wide_t r1_re;
    cfi_wide_t r1_im;
    int yi[];
    int yq[];

    cfi_acf_model::run(4, '{-7168, -3072, 1024, 9216}, '{0, 4096, 0, 0}, r0, r1_re, r1_im);
    check_wide("small R0", r0, 156 * (1 << 20));
    check_wide("small R1_re", r1_re, 27 * (1 << 20));
    check_wide("small R1_im", r1_im, -(1 << 25));

    // full-scale y, where R0 reaches 2^66
    yi = new[32];
    yq = new[32];
    foreach (yi[n]) yi[n] = -(1 << 30);
    cfi_acf_model::run(32, yi, yi, r0, r1_re, r1_im);
    check_wide("full R0", r0, 128'sh4_0000_0000_0000_0000);
    check_wide("full R1_re", r1_re, 128'sh3_E000_0000_0000_0000);
    check_wide("full R1_im", r1_im, 0);
    foreach (yq[n]) yq[n] = n % 2 == 0 ? (1 << 30) - 1 : -(1 << 30);
    cfi_acf_model::run(32, yi, yq, r0, r1_re, r1_im);
    check_wide("alternating R0", r0, 128'sh3_FFFF_FFF8_0000_0010);
    check_wide("alternating R1_re", r1_re, 128'sh7_C000_0000);
    check_wide("alternating R1_im", r1_im, 128'sh1FFF_FFFF_C000_0000);
  endfunction

  static function void avg_vectors();
    cfi_avg_model avg;
    cfi_acf_val_t lines[][];
    cfi_sum_val_t sums[][];
    bit line_valid[];
    cfi_wide_t full;

    full = cfi_wide_t'(1) <<< 66;
    lines = new[3];
    line_valid = new[3];
    foreach (lines[l]) lines[l] = new[16];
    foreach (lines[l, g]) begin
      lines[l][g] = '{r0: full - g - 100 * l, r1_re: -(full - 1) + 7 * g, r1_im: full / 2 + 3 * l};
    end
    avg = new();

    // widest window, 45 taps of values near 2^66
    line_valid = '{1, 1, 1};
    avg.run(16, 15, 3, 3, lines, line_valid, sums);
    check_wide("45 taps R0", sums[1][7].r0, 128'shB3_FFFF_FFFF_FFFF_ED31);
    check_wide("45 taps R1_re", sums[1][7].r1_re, -128'shB3_FFFF_FFFF_FFFF_F736);
    check_wide("45 taps R1_im", sums[1][7].r1_im, 128'sh5A_0000_0000_0000_0087);
    check_int("45 taps", sums[1][7].taps, 45);
    check_wide("corner R0", sums[0][0].r0, 128'sh3F_FFFF_FFFF_FFFF_FCA8);
    check_int("corner taps", sums[0][0].taps, 16);
    check_wide("far corner R1_re", sums[2][15].r1_re, -128'sh3F_FFFF_FFFF_FFFF_FAE8);
    check_int("far corner taps", sums[2][15].taps, 16);

    // even windows reach down, and a dropped line is a border
    line_valid = '{1, 0, 1};
    avg.run(16, 4, 2, 3, lines, line_valid, sums);
    check_wide("even edge R0", sums[0][0].r0, 128'sh7_FFFF_FFFF_FFFF_FFFF);
    check_int("even edge taps", sums[0][0].taps, 2);
    check_int("dropped line taps", sums[1][3].taps, 0);
    check_wide("after dropped R0", sums[2][15].r0, 128'shB_FFFF_FFFF_FFFF_FD7E);
    check_wide("after dropped R1_im", sums[2][15].r1_im, 128'sh6_0000_0000_0000_0012);
    check_int("after dropped taps", sums[2][15].taps, 3);
    check_wide("inner R1_re", sums[2][5].r1_re, -128'shF_FFFF_FFFF_FFFF_FF7E);
    check_int("inner taps", sums[2][5].taps, 4);
  endfunction

  static function void est_case(cfi_est_model est, string what, cfi_wide_t r0, cfi_wide_t r1_re,
                                cfi_wide_t r1_im, int taps, int ensemble, int phase, int power,
                                int variance);
    int seen_phase;
    int seen_power;
    int seen_variance;
    est.run(r0, r1_re, r1_im, taps, ensemble, seen_phase, seen_power, seen_variance);
    check_int({what, " phase"}, seen_phase, phase);
    check_int({what, " power"}, seen_power, power);
    check_int({what, " variance"}, seen_variance, variance);
  endfunction

  static function void est_vectors();
    cfi_est_model est;
    est = new();
    est_case(est, "all zero", 0, 0, 0, 1, 4, 0, 0, 0);
    est_case(est, "1 LSB^2", 128'sh400_0000, 0, 0, 1, 4, 0, 160, 255);
    est_case(est, "smallest R0", 1, 0, 0, 1, 4, 0, 1, 255);
    est_case(est, "diagonal", 4, 1, 1, 3, 8, 512, 1, 165);
    est_case(est, "negative imaginary axis", 10, 0, -5, 2, 6, -1024, 1, 128);
    est_case(est, "negative real axis", 128'sh100_0000_0000_0000_0000, -128'sh80_0000_0000_0000_0000, 0, 32,
             32, -2048, 768, 128);
    est_case(est, "largest words", 128'sh1FF_FFFF_FFFF_FFFF_FFFF, -128'sh100_0000_0000_0000_0000, 0, 45, 32,
             -2048, 776, 127);
    est_case(est, "fourth octant", 128'sh1FF_FFFF_FFFF_FFFF_FFFF, 128'shFF_FFFF_FFFF_FFFF_FFFF,
             -128'sh100_0000_0000_0000_0000, 45, 32, -512, 776, 75);
    est_case(est, "bits above the word", 128'sh200_0000_0000_0000_0005, 128'sh200_0000_0000_0000_0007, 3, 1, 4,
             264, 1, 0);
    est_case(est, "R0 wrapped to zero", 128'sh200_0000_0000_0000_0000, 0, 0, 1, 4, 0, 0, 0);
    est_case(est, "top bit is the sign", 128'sh1FF_FFFF_FFFF_FFFF_FFFF, 128'sh100_0000_0000_0000_0000, 0, 45, 32,
             -2048, 776, 127);
    est_case(est, "wide ratio", 128'sh40_0000_0000_0000_3039, 128'sh30_0000_0000_0000_0063,
             -128'sh1F_FFFF_FFFF_FFFF_FFEF, 9, 16, -383, 781, 25);
    est_case(est, "small R1", 128'sh4_0000_0000_0000_0000, 128'sh100_0000_0000, 128'sh200_0000_0000, 45, 5,
             722, 707, 255);
  endfunction

  // number of failed checks
  static function int run();
    failures = 0;
    filter_vectors();
    acf_vectors();
    avg_vectors();
    est_vectors();
    return failures;
  endfunction

endclass
