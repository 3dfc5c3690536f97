// Rayleigh-Ritz step alone: K x K Hermitian H in, rotation, order, Ritz values and rank out
class cfi_ecf_ritz_model;

  localparam int RitzValueW = 30;

  int vectors;
  bit zero[VectorsMax];

  // Q[row][column] on q_o, s1.26 parts, index order
  longint q_re[VectorsMax][VectorsMax];
  longint q_im[VectorsMax][VectorsMax];

  // sorted column indices (order_o), the sorted Ritz values (ritz_o), and the 30-bit values that the sort
  // and the rank rule use, sorted and by column index
  int order[VectorsMax];
  logic [RitzW-1:0] ritz[VectorsMax];
  longint ritz_sorted[VectorsMax];
  longint ritz_by_index[VectorsMax];
  int zero_count;
  int rank;

  // H after the sweeps, 2^-6 of Cn, index order, upper triangle
  cfi_ecf_wide_t h_re[VectorsMax][VectorsMax];
  cfi_ecf_wide_t h_im[VectorsMax][VectorsMax];

  // accumulated Q, s1.28, position order
  cfi_ecf_wide_t acc_re[VectorsMax][VectorsMax];
  cfi_ecf_wide_t acc_im[VectorsMax][VectorsMax];
  int index_at[VectorsMax];

  function new();
    vectors = 0;
    zero_count = 0;
    rank = 0;
  endfunction

  // m + 3 sweeps, m pivot pairs a round
  static function int sweeps(int vectors);
    return (vectors + vectors % 2) / 2 + 3;
  endfunction

  // new position x holds what position permutation(x) held
  static function int permutation(int padded, int x);
    int table8[8];
    table8 = '{0, 3, 1, 5, 2, 7, 4, 6};
    case (padded)
      2: return x;
      4: begin
        int table4[4];
        table4 = '{0, 3, 1, 2};
        return table4[x];
      end
      6: begin
        int table6[6];
        table6 = '{0, 3, 1, 5, 2, 4};
        return table6[x];
      end
      default: return table8[x];
    endcase
  endfunction

  // full Hermitian entry from the upper triangle
  function void entry(int row, int column, output cfi_ecf_wide_t re, output cfi_ecf_wide_t im);
    if (row <= column) begin
      re = h_re[row][column];
      im = h_im[row][column];
    end else begin
      re = h_re[column][row];
      im = -h_im[column][row];
    end
  endfunction

  function bit active_at(int position);
    return index_at[position] < vectors && !zero[index_at[position]];
  endfunction

  // rotation of one pair: c, sr, si in s1.27
  static function void rotation(cfi_ecf_wide_t a, cfi_ecf_wide_t b, cfi_ecf_wide_t hr, cfi_ecf_wide_t hi,
                                output cfi_ecf_wide_t c, output cfi_ecf_wide_t sr,
                                output cfi_ecf_wide_t si);
    cfi_ecf_wide_t delta;
    cfi_ecf_wide_t sign;
    cfi_ecf_wide_t magnitude;
    cfi_ecf_wide_t r2;
    cfi_ecf_wide_t cos2;
    cfi_ecf_wide_t gr;
    cfi_ecf_wide_t gi;
    cfi_ecf_wide_t x2;
    longint u;
    longint w;
    int eu;
    int ew;
    int shift;
    int shift2;
    delta = b - a;
    sign = delta >= 0 ? 1 : -1;
    magnitude = delta >= 0 ? delta : -delta;
    r2 = delta * delta + 4 * (hr * hr + hi * hi);
    cfi_ecf_rsqrt_model::rsqrt(r2, u, eu);
    shift = -26 - eu;
    cos2 = cfi_ecf_round_shift(magnitude * u, shift);
    gr = cfi_ecf_round_shift(2 * sign * hr * u, shift);
    gi = cfi_ecf_round_shift(2 * sign * hi * u, shift);
    x2 = (cfi_ecf_wide_t'(1) <<< 27) + 2 * cos2;
    cfi_ecf_rsqrt_model::rsqrt(x2, w, ew);
    shift2 = -26 - ew;
    c = cfi_ecf_round_shift(((cfi_ecf_wide_t'(1) <<< 26) + cos2) * w, 12 + shift2);
    sr = cfi_ecf_round_shift(gr * w, 12 + shift2);
    si = cfi_ecf_round_shift(gi * w, 12 + shift2);
  endfunction

  // h_in_re/h_in_im hold H (upper triangle used) in units of 2^-6 of Cn, trace the normalized trace
  function void step(cfi_ecf_cfg_t cfg, int vectors, longint h_in_re[VectorsMax][VectorsMax],
                     longint h_in_im[VectorsMax][VectorsMax], bit zero_in[VectorsMax], longint trace);
    int padded;
    int pairs;
    int rounds;
    cfi_ecf_wide_t c[VectorsMax/2];
    cfi_ecf_wide_t sr[VectorsMax/2];
    cfi_ecf_wide_t si[VectorsMax/2];
    cfi_ecf_wide_t t_re[VectorsMax][VectorsMax];
    cfi_ecf_wide_t t_im[VectorsMax][VectorsMax];
    cfi_ecf_wide_t n_re[VectorsMax][VectorsMax];
    cfi_ecf_wide_t n_im[VectorsMax][VectorsMax];
    int moved[VectorsMax];
    bit active[VectorsMax];
    int key_active[VectorsMax];

    this.vectors = vectors;
    foreach (zero[j]) zero[j] = j < vectors ? zero_in[j] : 1'b0;
    padded = vectors + vectors % 2;
    pairs = padded / 2;
    rounds = sweeps(vectors) * (padded - 1);

    // take the written triangle, with inactive rows, columns and diagonal imaginary parts as zero
    foreach (h_re[i, j]) begin
      bit keep;
      keep = i <= j && j < vectors && !zero[i] && !zero[j];
      h_re[i][j] = keep ? cfi_ecf_wide_t'(h_in_re[i][j]) : 0;
      h_im[i][j] = keep && i != j ? cfi_ecf_wide_t'(h_in_im[i][j]) : 0;
    end
    foreach (acc_re[r, x]) begin
      acc_re[r][x] = r == x && r < vectors ? cfi_ecf_wide_t'(1) <<< 28 : 0;
      acc_im[r][x] = 0;
    end
    foreach (index_at[x]) index_at[x] = x;

    for (int round = 0; round < rounds; round++) begin

      // rotations from the H at the start of the round
      for (int i = 0; i < pairs; i++) begin
        int p;
        int q;
        p = 2 * i;
        q = p + 1;
        if (!active_at(p) || !active_at(q) || (h_re[p][q] == 0 && h_im[p][q] == 0)) begin
          c[i] = cfi_ecf_wide_t'(1) <<< 27;
          sr[i] = 0;
          si[i] = 0;
        end else begin
          rotation(h_re[p][p], h_re[q][q], h_re[p][q], h_im[p][q], c[i], sr[i], si[i]);
        end
      end

      // right step T = H J
      for (int r = 0; r < padded; r++) begin
        for (int i = 0; i < pairs; i++) begin
          cfi_ecf_wide_t x_re;
          cfi_ecf_wide_t x_im;
          cfi_ecf_wide_t y_re;
          cfi_ecf_wide_t y_im;
          entry(r, 2 * i, x_re, x_im);
          entry(r, 2 * i + 1, y_re, y_im);
          t_re[r][2*i] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_re - sr[i] * y_re - si[i] * y_im, 27), 38);
          t_im[r][2*i] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_im - sr[i] * y_im + si[i] * y_re, 27), 38);
          t_re[r][2*i+1] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_re - si[i] * x_im + c[i] * y_re, 27), 38);
          t_im[r][2*i+1] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_im + si[i] * x_re + c[i] * y_im, 27), 38);
        end
      end

      // left step H_new = J^H T, upper triangle kept
      foreach (n_re[i, j]) begin
        n_re[i][j] = 0;
        n_im[i][j] = 0;
      end
      for (int s = 0; s < padded; s++) begin
        for (int i = 0; i < pairs; i++) begin
          cfi_ecf_wide_t x_re;
          cfi_ecf_wide_t x_im;
          cfi_ecf_wide_t y_re;
          cfi_ecf_wide_t y_im;
          int p;
          int q;
          p = 2 * i;
          q = p + 1;
          x_re = t_re[p][s];
          x_im = t_im[p][s];
          y_re = t_re[q][s];
          y_im = t_im[q][s];
          if (p <= s) begin
            n_re[p][s] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_re - sr[i] * y_re + si[i] * y_im, 27), 38);
            n_im[p][s] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_im - sr[i] * y_im - si[i] * y_re, 27), 38);
          end
          if (q <= s) begin
            n_re[q][s] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_re + si[i] * x_im + c[i] * y_re, 27), 38);
            n_im[q][s] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_im - si[i] * x_re + c[i] * y_im, 27), 38);
          end
        end
      end
      for (int i = 0; i < pairs; i++) begin
        n_re[2*i][2*i+1] = 0;
        n_im[2*i][2*i+1] = 0;
        n_im[2*i][2*i] = 0;
        n_im[2*i+1][2*i+1] = 0;
      end
      h_re = n_re;
      h_im = n_im;

      // Q = Q J on rows below K
      for (int r = 0; r < vectors; r++) begin
        for (int i = 0; i < pairs; i++) begin
          cfi_ecf_wide_t x_re;
          cfi_ecf_wide_t x_im;
          cfi_ecf_wide_t y_re;
          cfi_ecf_wide_t y_im;
          x_re = acc_re[r][2*i];
          x_im = acc_im[r][2*i];
          y_re = acc_re[r][2*i+1];
          y_im = acc_im[r][2*i+1];
          acc_re[r][2*i] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_re - sr[i] * y_re - si[i] * y_im, 27), 30);
          acc_im[r][2*i] = cfi_ecf_sign_extend(cfi_ecf_round_shift(c[i] * x_im - sr[i] * y_im + si[i] * y_re, 27), 30);
          acc_re[r][2*i+1] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_re - si[i] * x_im + c[i] * y_re, 27), 30);
          acc_im[r][2*i+1] = cfi_ecf_sign_extend(cfi_ecf_round_shift(sr[i] * x_im + si[i] * x_re + c[i] * y_im, 27), 30);
        end
      end

      // permutation of the round
      for (int x = 0; x < padded; x++) begin
        for (int y = x; y < padded; y++) entry(permutation(padded, x), permutation(padded, y), n_re[x][y], n_im[x][y]);
      end
      for (int x = 0; x < padded; x++) begin
        for (int y = x; y < padded; y++) begin
          h_re[x][y] = n_re[x][y];
          h_im[x][y] = n_im[x][y];
        end
      end
      for (int r = 0; r < vectors; r++) begin
        for (int x = 0; x < padded; x++) begin
          t_re[r][x] = acc_re[r][permutation(padded, x)];
          t_im[r][x] = acc_im[r][permutation(padded, x)];
        end
        for (int x = 0; x < padded; x++) begin
          acc_re[r][x] = t_re[r][x];
          acc_im[r][x] = t_im[r][x];
        end
      end
      for (int x = 0; x < padded; x++) moved[x] = index_at[permutation(padded, x)];
      for (int x = 0; x < padded; x++) index_at[x] = moved[x];
    end

    // Q on its port
    foreach (q_re[i, j]) begin
      q_re[i][j] = i < vectors && j < vectors ? longint'(cfi_ecf_round_shift(acc_re[i][j], 2)) : 0;
      q_im[i][j] = i < vectors && j < vectors ? longint'(cfi_ecf_round_shift(acc_im[i][j], 2)) : 0;
    end

    // Ritz values, sort and rank
    zero_count = 0;
    for (int j = 0; j < VectorsMax; j++) begin
      cfi_ecf_wide_t value;
      active[j] = j < vectors && !zero[j];
      if (j < vectors && zero[j]) zero_count++;
      value = cfi_ecf_round_shift(h_re[j][j], 6);
      if (value < 0) value = 0;
      if (value > (cfi_ecf_wide_t'(1) <<< RitzValueW) - 1) value = (cfi_ecf_wide_t'(1) <<< RitzValueW) - 1;
      ritz_by_index[j] = active[j] ? longint'(value) : 0;
      key_active[j] = active[j];
    end
    for (int p = 0; p < VectorsMax; p++) order[p] = p;
    for (int p = 1; p < VectorsMax; p++) begin
      for (int s = p; s > 0; s--) begin
        int upper;
        int lower;
        bit swap;
        upper = order[s-1];
        lower = order[s];
        swap = key_active[lower] > key_active[upper] ||
            (key_active[lower] == key_active[upper] && ritz_by_index[lower] > ritz_by_index[upper]);
        if (!swap) break;
        order[s-1] = lower;
        order[s] = upper;
      end
    end
    foreach (ritz[p]) begin
      ritz_sorted[p] = ritz_by_index[order[p]];
      ritz[p] = register_value(ritz_sorted[p]);
    end
    rank = pick_rank(cfg, vectors, ritz_sorted, order, active, trace);
  endfunction

  // RITZ of a 30-bit Ritz value, in units of 2^6 of Cn
  static function logic [RitzW-1:0] register_value(longint value);
    cfi_ecf_wide_t rounded;
    rounded = cfi_ecf_round_shift(cfi_ecf_wide_t'(value), 6);
    if (rounded > (cfi_ecf_wide_t'(1) <<< RitzW) - 1) rounded = (cfi_ecf_wide_t'(1) <<< RitzW) - 1;
    return RitzW'(rounded);
  endfunction

  // rank rule on the sorted 30-bit values; active by column index
  static function int pick_rank(cfi_ecf_cfg_t cfg, int vectors, longint sorted[VectorsMax],
                                int order[VectorsMax], bit active[VectorsMax], longint trace);
    int count;
    int value;
    if (trace == 0) return 0;
    if (cfg.rank_mode == RankFixed) return int'(cfg.rank);
    count = 0;
    for (int p = 0; p < VectorsMax; p++) begin
      if (!active[order[p]]) break;
      if ((longint'(sorted[p]) << 16) < longint'(cfg.tau) * trace) break;
      count++;
    end
    value = count;
    if (value < int'(cfg.rank_min)) value = int'(cfg.rank_min);
    if (value > int'(cfg.rank_max)) value = int'(cfg.rank_max);
    return value;
  endfunction

endclass
