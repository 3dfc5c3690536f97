class cfi_ecf_solver_model;

  // Cn carries CnExtra bits below the reported exponent, and the normalized trace lies in [2^28, 2^29]
  localparam int CnExtra = 6;
  localparam int TraceLength = 23 + CnExtra;
  localparam int WorkBits = 27;
  localparam int CoefW = 32;
  localparam int FloorBase = 74;
  localparam int ProductW = 33;
  localparam int HW = 38;

  // results of the last solve
  logic [BasisRowW-1:0] basis_rows[FramesMax];
  int rank;
  cfi_ecf_status_t status;
  logic [RitzW-1:0] ritz[VectorsMax];
  bit warm_valid;

  // how the last solve started, and its intermediate results for unit benches; exponent is the
  // normalization shift e, which status.exponent reports plus the Cn extension
  bit started_warm;
  int exponent;
  longint trace_n;
  cfi_ecf_wide_t cn_re[FramesMax][FramesMax];
  cfi_ecf_wide_t cn_im[FramesMax][FramesMax];
  cfi_ecf_wide_t v_re[FramesMax][VectorsMax];
  cfi_ecf_wide_t v_im[FramesMax][VectorsMax];
  bit zero[VectorsMax];
  longint h_re[VectorsMax][VectorsMax];
  longint h_im[VectorsMax][VectorsMax];

  // warm result: the vectors of the last publication, s1.26, its zeroed count and configuration
  bit warm_exists;
  cfi_ecf_wide_t warm_re[FramesMax][VectorsMax];
  cfi_ecf_wide_t warm_im[FramesMax][VectorsMax];
  int warm_zero_count;
  cfi_ecf_cfg_t warm_cfg;

  cfi_ecf_ritz_model ritz_step;

  function new();
    ritz_step = new();
    reset();
  endfunction

  // reset clears the warm-valid flag and the warm result
  function void reset();
    warm_valid = 0;
    warm_exists = 0;
    started_warm = 0;
    rank = 0;
    status = '0;
    exponent = 0;
    trace_n = 0;
    foreach (ritz[j]) ritz[j] = '0;
    foreach (basis_rows[n]) basis_rows[n] = '0;
  endfunction

  function cfi_ecf_solver_model copy();
    cfi_ecf_solver_model other;
    other = new();
    other.warm_valid = warm_valid;
    other.warm_exists = warm_exists;
    other.warm_re = warm_re;
    other.warm_im = warm_im;
    other.warm_zero_count = warm_zero_count;
    other.warm_cfg = warm_cfg;
    return other;
  endfunction

  // a cycle with ENABLE low between two solves
  function void clear_warm();
    warm_valid = 0;
  endfunction

  // 1 when a solve of cfg would start warm with the flag set
  function bit warm_eligible(cfi_ecf_cfg_t cfg);
    return cfg.start_mode == StartWarm && warm_exists && warm_cfg.frames == cfg.frames &&
        warm_cfg.vectors == cfg.vectors && warm_cfg.start_mode == StartWarm;
  endfunction

  // one block: c_re/c_im the exact upper triangle (n <= m), start_rows the start page, enable the ENABLE
  // bit at publication; the warm-valid flag is the one kept here (named solve_block, solve is a keyword)
  function void solve_block(cfi_ecf_pkg::cfi_ecf_cfg_t cfg, longint c_re[32][32], longint c_im[32][32],
                            longint trace, logic [cfi_ecf_pkg::StartRowW-1:0] start_rows[32], bit enable);
    solve_with(cfg, c_re, c_im, trace, start_rows, warm_valid && warm_eligible(cfg));
    warm_valid = enable;
  endfunction

  static function int slen(cfi_ecf_wide_t value);
    return cfi_ecf_bit_length(value >= 0 ? value : -value - 1);
  endfunction

  static function cfi_ecf_wide_t sat(cfi_ecf_wide_t value, int width);
    bit clipped;
    return cfi_ecf_saturate(value, width, clipped);
  endfunction

  // W = Cn x for one column x, exact
  function void product(int frames, cfi_ecf_wide_t x_re[FramesMax], cfi_ecf_wide_t x_im[FramesMax],
                        output cfi_ecf_wide_t w_re[FramesMax], output cfi_ecf_wide_t w_im[FramesMax]);
    foreach (w_re[t]) begin
      w_re[t] = 0;
      w_im[t] = 0;
    end
    for (int t = 0; t < frames; t++) begin
      for (int m = 0; m < frames; m++) begin
        w_re[t] += cn_re[t][m] * x_re[m] - cn_im[t][m] * x_im[m];
        w_im[t] += cn_re[t][m] * x_im[m] + cn_im[t][m] * x_re[m];
      end
    end
  endfunction

  // column shift to parts of magnitude below 2^WorkBits; returns g
  static function int shift_column(int frames, ref cfi_ecf_wide_t a_re[FramesMax],
                                   ref cfi_ecf_wide_t a_im[FramesMax]);
    int length;
    int g;
    length = 0;
    for (int t = 0; t < frames; t++) begin
      if (slen(a_re[t]) > length) length = slen(a_re[t]);
      if (slen(a_im[t]) > length) length = slen(a_im[t]);
    end
    g = length - WorkBits;
    for (int t = 0; t < frames; t++) begin
      a_re[t] = cfi_ecf_round_shift(a_re[t], g);
      a_im[t] = cfi_ecf_round_shift(a_im[t], g);
    end
    return g;
  endfunction

  // the whole solve with the warm decision given
  function void solve_with(cfi_ecf_cfg_t cfg, longint c_re[32][32], longint c_im[32][32], longint trace,
                           logic [StartRowW-1:0] start_rows[32], bit warm);
    int frames;
    int vectors;
    cfi_ecf_wide_t s_re[FramesMax][VectorsMax];
    cfi_ecf_wide_t s_im[FramesMax][VectorsMax];
    cfi_ecf_wide_t q_re[FramesMax][VectorsMax];
    cfi_ecf_wide_t q_im[FramesMax][VectorsMax];
    cfi_ecf_wide_t out_re[FramesMax][VectorsMax];
    cfi_ecf_wide_t out_im[FramesMax][VectorsMax];
    cfi_ecf_wide_t x_re[FramesMax];
    cfi_ecf_wide_t x_im[FramesMax];
    cfi_ecf_wide_t w_re[FramesMax];
    cfi_ecf_wide_t w_im[FramesMax];
    int zero_count;

    frames = int'(cfg.frames);
    vectors = int'(cfg.vectors);
    started_warm = warm;

    // normalization
    exponent = trace > 0 ? cfi_ecf_bit_length(cfi_ecf_wide_t'(trace)) - TraceLength : 0;
    foreach (cn_re[n, m]) begin
      cn_re[n][m] = 0;
      cn_im[n][m] = 0;
    end
    for (int m = 0; m < frames; m++) begin
      for (int n = 0; n <= m; n++) begin
        cn_re[n][m] = cfi_ecf_round_shift(cfi_ecf_wide_t'(c_re[n][m]), exponent);
        cn_im[n][m] = n == m ? 0 : cfi_ecf_round_shift(cfi_ecf_wide_t'(c_im[n][m]), exponent);
        cn_re[m][n] = cn_re[n][m];
        cn_im[m][n] = -cn_im[n][m];
      end
    end
    trace_n = longint'(cfi_ecf_round_shift(cfi_ecf_wide_t'(trace), exponent));

    // start vectors
    foreach (v_re[n, j]) begin
      v_re[n][j] = 0;
      v_im[n][j] = 0;
      s_re[n][j] = 0;
      s_im[n][j] = 0;
    end
    for (int n = 0; n < frames; n++) begin
      for (int j = 0; j < vectors; j++) begin
        s_re[n][j] = cfi_ecf_wide_t'($signed(start_rows[n][StartWordW*j+:StartW])) <<< (BasisFrac - StartFrac);
        s_im[n][j] = cfi_ecf_wide_t'($signed(start_rows[n][StartWordW*j+StartW+:StartW])) <<< (BasisFrac - StartFrac);
        if (warm && j < vectors - warm_zero_count) begin
          v_re[n][j] = warm_re[n][j];
          v_im[n][j] = warm_im[n][j];
        end else begin
          v_re[n][j] = s_re[n][j];
          v_im[n][j] = s_im[n][j];
        end
      end
    end

    // iterations
    foreach (zero[j]) zero[j] = 0;
    for (int iteration = 0; iteration < int'(cfg.iters); iteration++) begin
      foreach (q_re[n, j]) begin
        q_re[n][j] = 0;
        q_im[n][j] = 0;
      end
      for (int j = 0; j < vectors; j++) begin
        int exponent_w;
        cfi_ecf_wide_t norm;
        int floor_shift;
        bit zeroed;

        // product with Cn
        for (int m = 0; m < FramesMax; m++) begin
          x_re[m] = v_re[m][j];
          x_im[m] = v_im[m][j];
        end
        product(frames, x_re, x_im, w_re, w_im);
        exponent_w = shift_column(frames, w_re, w_im);

        // two passes of classical Gram-Schmidt against this iteration's columns
        if (j >= 1) begin
          for (int pass = 0; pass < 2; pass++) begin
            cfi_ecf_wide_t r_re[VectorsMax];
            cfi_ecf_wide_t r_im[VectorsMax];
            cfi_ecf_wide_t a_re[FramesMax];
            cfi_ecf_wide_t a_im[FramesMax];
            for (int i = 0; i < j; i++) begin
              cfi_ecf_wide_t sum_re;
              cfi_ecf_wide_t sum_im;
              sum_re = 0;
              sum_im = 0;
              for (int t = 0; t < frames; t++) begin
                sum_re += q_re[t][i] * w_re[t] + q_im[t][i] * w_im[t];
                sum_im += q_re[t][i] * w_im[t] - q_im[t][i] * w_re[t];
              end
              r_re[i] = sat(cfi_ecf_round_shift(sum_re, BasisFrac), CoefW);
              r_im[i] = sat(cfi_ecf_round_shift(sum_im, BasisFrac), CoefW);
            end
            foreach (a_re[t]) begin
              a_re[t] = 0;
              a_im[t] = 0;
            end
            for (int t = 0; t < frames; t++) begin
              a_re[t] = w_re[t] <<< BasisFrac;
              a_im[t] = w_im[t] <<< BasisFrac;
              for (int i = 0; i < j; i++) begin
                a_re[t] -= q_re[t][i] * r_re[i] - q_im[t][i] * r_im[i];
                a_im[t] -= q_re[t][i] * r_im[i] + q_im[t][i] * r_re[i];
              end
            end
            exponent_w += shift_column(frames, a_re, a_im) - BasisFrac;
            w_re = a_re;
            w_im = a_im;
          end
        end

        // norm, floor and scaling
        norm = 0;
        for (int t = 0; t < frames; t++) norm += w_re[t] * w_re[t] + w_im[t] * w_im[t];
        floor_shift = FloorBase - 2 * exponent_w;
        if (floor_shift < 0) floor_shift = 0;
        zeroed = floor_shift >= 100 || norm < (cfi_ecf_wide_t'(1) <<< floor_shift);
        zero[j] = zeroed;
        if (!zeroed) begin
          longint mant;
          int exp;
          cfi_ecf_rsqrt_model::rsqrt(norm, mant, exp);
          for (int t = 0; t < frames; t++) begin
            q_re[t][j] = sat(cfi_ecf_round_shift(w_re[t] * mant, -(exp + BasisFrac)), BasisW);
            q_im[t][j] = sat(cfi_ecf_round_shift(w_im[t] * mant, -(exp + BasisFrac)), BasisW);
          end
        end
      end
      v_re = q_re;
      v_im = q_im;
    end

    // Rayleigh-Ritz products
    foreach (h_re[i, j]) begin
      h_re[i][j] = 0;
      h_im[i][j] = 0;
    end
    for (int j = 0; j < vectors; j++) begin
      cfi_ecf_wide_t u_re[FramesMax];
      cfi_ecf_wide_t u_im[FramesMax];
      for (int m = 0; m < FramesMax; m++) begin
        x_re[m] = v_re[m][j];
        x_im[m] = v_im[m][j];
      end
      product(frames, x_re, x_im, w_re, w_im);
      for (int t = 0; t < FramesMax; t++) begin
        u_re[t] = sat(cfi_ecf_round_shift(w_re[t], BasisFrac - 2), ProductW);
        u_im[t] = sat(cfi_ecf_round_shift(w_im[t], BasisFrac - 2), ProductW);
      end
      for (int i = 0; i <= j; i++) begin
        cfi_ecf_wide_t sum_re;
        cfi_ecf_wide_t sum_im;
        sum_re = 0;
        sum_im = 0;
        for (int t = 0; t < frames; t++) begin
          sum_re += v_re[t][i] * u_re[t] + v_im[t][i] * u_im[t];
          sum_im += v_re[t][i] * u_im[t] - v_im[t][i] * u_re[t];
        end
        h_re[i][j] = longint'(sat(cfi_ecf_round_shift(sum_re, BasisFrac - 4), HW));
        h_im[i][j] = i == j ? 0 : longint'(sat(cfi_ecf_round_shift(sum_im, BasisFrac - 4), HW));
      end
    end
    ritz_step.step(cfg, vectors, h_re, h_im, zero, trace_n);
    zero_count = ritz_step.zero_count;

    // rotation into sorted Ritz vectors
    foreach (out_re[n, p]) begin
      out_re[n][p] = 0;
      out_im[n][p] = 0;
    end
    for (int p = 0; p < vectors - zero_count; p++) begin
      int column;
      column = ritz_step.order[p];
      for (int t = 0; t < frames; t++) begin
        cfi_ecf_wide_t sum_re;
        cfi_ecf_wide_t sum_im;
        sum_re = 0;
        sum_im = 0;
        for (int i = 0; i < vectors; i++) begin
          sum_re += v_re[t][i] * ritz_step.q_re[i][column] - v_im[t][i] * ritz_step.q_im[i][column];
          sum_im += v_re[t][i] * ritz_step.q_im[i][column] + v_im[t][i] * ritz_step.q_re[i][column];
        end
        out_re[t][p] = sat(cfi_ecf_round_shift(sum_re, BasisFrac), BasisW);
        out_im[t][p] = sat(cfi_ecf_round_shift(sum_im, BasisFrac), BasisW);
      end
    end

    // publication
    foreach (basis_rows[n]) begin
      basis_rows[n] = '0;
      if (n < frames)
        for (int p = 0; p < VectorsMax; p++)
          basis_rows[n][BasisWordW*p+:BasisWordW] = {BasisW'(out_im[n][p]), BasisW'(out_re[n][p])};
    end
    rank = ritz_step.rank;
    status.rank = RankW'(rank);
    status.zero_columns = VectorsW'(zero_count);
    status.exponent = ExpW'(trace > 0 ? exponent + CnExtra : 0);
    for (int p = 0; p < VectorsMax; p++) ritz[p] = p < vectors ? ritz_step.ritz[p] : '0;

    // every publication becomes the warm result
    warm_exists = 1;
    warm_re = out_re;
    warm_im = out_im;
    warm_zero_count = zero_count;
    warm_cfg = cfg;
  endfunction

endclass
