`include "cfi_assert.svh"

module tb_jacobi;

  import cfi_ecf_pkg::*;
  import cfi_ecf_model_pkg::*;

  localparam int HW = 38;
  localparam int TraceNW = 30;
  localparam int QOutW = BasisW;
  localparam int QOutFrac = BasisFrac;
  localparam int InW = 78;
  localparam int WatchdogCycles = 4000;
  localparam int RandomCases = 60;
  localparam int RsqrtDense = 1 << 16;
  localparam int RsqrtRandom = 40000;
  localparam real UnitaryBound = 2.0 ** (-19);
  localparam real RoundingBound = 2.0 ** (-18);
  localparam real DiagonalFloor = 64.0;
  localparam real TraceScale = 2.0 ** 28;
  localparam longint TraceLow = 64'd1 << 28;
  localparam longint TraceHigh = (64'd1 << 29) - 1;

  // J(K) of the Rayleigh-Ritz chapter, indexed by K
  localparam int Latency[VectorsMax+1] = '{0, 0, 154, 572, 572, 1164, 1164, 1897, 1897};

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  // reciprocal square root under test
  logic rsqrt_valid_i;
  logic [InW-1:0] rsqrt_x_i;
  logic rsqrt_valid_o;
  logic [25:0] rsqrt_mant_o;
  logic signed [7:0] rsqrt_exp_o;

  cfi_ecf_rsqrt #(
      .InW(InW)
  ) u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rsqrt_valid_i),
      .x_i    (rsqrt_x_i),
      .valid_o(rsqrt_valid_o),
      .mant_o (rsqrt_mant_o),
      .exp_o  (rsqrt_exp_o)
  );

  // Rayleigh-Ritz unit under test
  logic h_write_i;
  logic [VectorIdxW-1:0] h_row_i;
  logic [VectorIdxW-1:0] h_col_i;
  logic signed [HW-1:0] h_re_i;
  logic signed [HW-1:0] h_im_i;
  logic start_i;
  logic [VectorsMax-1:0] zero_i;
  logic [TraceNW-1:0] trace_i;
  cfi_ecf_cfg_t cfg_i;
  logic busy_o;
  logic done_o;
  logic [VectorsMax-1:0][VectorsMax-1:0][BasisWordW-1:0] q_o;
  logic [VectorsMax-1:0][VectorIdxW-1:0] order_o;
  logic [VectorsMax-1:0][RitzW-1:0] ritz_o;
  logic [VectorsW-1:0] zero_count_o;
  logic [RankW-1:0] rank_o;

  cfi_ecf_jacobi dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .h_write_i   (h_write_i),
      .h_row_i     (h_row_i),
      .h_col_i     (h_col_i),
      .h_re_i      (h_re_i),
      .h_im_i      (h_im_i),
      .start_i     (start_i),
      .zero_i      (zero_i),
      .trace_i     (trace_i),
      .cfg_i       (cfg_i),
      .busy_o      (busy_o),
      .done_o      (done_o),
      .q_o         (q_o),
      .order_o     (order_o),
      .ritz_o      (ritz_o),
      .zero_count_o(zero_count_o),
      .rank_o      (rank_o)
  );

  `CFI_ASSERT_KNOWN(BusyKnown, {busy_o, done_o})
  `CFI_ASSERT_KNOWN(ResultKnown, done_o ? {q_o, order_o, ritz_o, zero_count_o, rank_o} : '0)
  `CFI_ASSERT(DoneNotBusy, done_o |-> !busy_o)
  `CFI_ASSERT(BusyUntilDone, busy_o && !$past(done_o) |=> busy_o || done_o)

  cfi_ecf_ritz_model model = new();
  int errors;
  int checks;
  real worst_unitary;
  real worst_rsqrt;
  int latency[VectorsMax+1];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // reciprocal square root from the seed table formula and the integer steps of the chapter
  longint unsigned seed_table[193];

  function automatic longint unsigned round_shift(longint unsigned value, int shift);
    return (value + (64'd1 << (shift - 1))) >> shift;
  endfunction

  function automatic void reference_rsqrt(logic [InW-1:0] x, output longint unsigned mant, output int exp);
    int length;
    int k;
    logic [InW+29:0] padded;
    longint unsigned m;
    longint unsigned segment;
    longint unsigned frac;
    longint unsigned y0;
    longint unsigned square;
    longint unsigned prod;
    longint unsigned step;
    if (x == '0) begin
      mant = 0;
      exp  = 0;
      return;
    end
    length = 0;
    for (int b = 0; b < InW; b++) begin
      if (x[b]) length = b + 1;
    end
    k = (length - 1) / 2;
    padded = {x, 30'b0} >> (2 * k);
    m = padded[31:0];
    segment = (m >> 24) - 64;
    frac = (m >> 8) & 64'hFFFF;
    y0 = seed_table[segment] - round_shift((seed_table[segment] - seed_table[segment+1]) * frac, 16);
    square = round_shift(y0 * y0, 20);
    prod = round_shift(m * square, 30);
    step = (64'd3 << 28) - prod;
    mant = round_shift(y0 * step, 27);
    if (mant < (64'd1 << 25)) mant = 64'd1 << 25;
    if (mant > (64'd1 << 26) - 1) mant = (64'd1 << 26) - 1;
    exp = -26 - k;
  endfunction

  function automatic real to_real(logic [InW-1:0] x);
    longint unsigned high;
    longint unsigned low;
    high = 64'(x >> 32);
    low = 64'(x[31:0]);
    return real'(high) * 4294967296.0 + real'(low);
  endfunction

  logic [InW-1:0] rsqrt_sent[$];

  always @(posedge clk_i) begin
    if (rst_ni && rsqrt_valid_o) begin
      logic [InW-1:0] x;
      longint unsigned mant;
      int exp;
      x = rsqrt_sent.pop_front();
      reference_rsqrt(x, mant, exp);
      checks++;
      if (rsqrt_mant_o != 26'(mant) || int'(rsqrt_exp_o) != exp) begin
        fail($sformatf("rsqrt(%0d) = %0d * 2^%0d, expected %0d * 2^%0d", x, rsqrt_mant_o, rsqrt_exp_o, mant,
                       exp));
      end
      if (x != '0) begin
        real error;
        error = real'(rsqrt_mant_o) * 2.0 ** real'(rsqrt_exp_o) * $sqrt(to_real(x)) - 1.0;
        if (error < 0.0) error = -error;
        if (error > worst_rsqrt) worst_rsqrt = error;
        if (error > 2.0 ** (-25)) fail($sformatf("rsqrt(%0d) relative error %g", x, error));
      end
    end
  end

  // matrices
  typedef enum int {
    FullRank,
    Spread,
    Deficient,
    Diagonal,
    AllZero
  } kind_e;

  longint h_re[VectorsMax][VectorsMax];
  longint h_im[VectorsMax][VectorsMax];

  // expected results of a vector file case
  longint expect_q_re[VectorsMax][VectorsMax];
  longint expect_q_im[VectorsMax][VectorsMax];
  int expect_order[VectorsMax];
  longint expect_ritz[VectorsMax];
  int expect_zero_count;
  int expect_rank;

  int flagged_misses;
  int unconverged;
  real worst_rounding;
  int file_cases;
  bit use_model;
  string vector_path;

  // Module tasks are inlined at every call in Verilator, with their fixed loops unrolled, which gave this
  // bench one function that took over half an hour to compile. Class methods are compiled once.
  class bench_steps;

    task automatic send_rsqrt(logic [InW-1:0] x);
      rsqrt_valid_i <= 1'b1;
      rsqrt_x_i <= x;
      rsqrt_sent.push_back(x);
      @(posedge clk_i);
      rsqrt_valid_i <= 1'b0;
      rsqrt_x_i <= 'x;
    endtask

    task automatic run_rsqrt();
      for (int x = 0; x <= RsqrtDense; x++) send_rsqrt(InW'(x));
      for (int b = 1; b <= InW; b++) begin
        send_rsqrt(InW'(1) << (b - 1));
        send_rsqrt((InW'(1) << b) - 1);
        send_rsqrt((InW'(1) << (b - 1)) + 1);
      end
      for (int n = 0; n < RsqrtRandom; n++) begin
        logic [InW-1:0] x;
        int b = $urandom_range(InW, 1);
        x = {$urandom(), $urandom(), $urandom()};
        x = (x & ((InW'(1) << b) - 1)) | (InW'(1) << (b - 1));
        send_rsqrt(x);
        if ($urandom_range(3) == 0) @(posedge clk_i);
      end
      repeat (20) @(posedge clk_i);
      if (rsqrt_sent.size() != 0) fail("rsqrt results missing");
    endtask

    function automatic real gauss();
      real u1 = (real'($urandom_range(1 << 30, 1)) / real'(1 << 30));
      real u2 = real'($urandom()) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    // H = A D A^H, scaled so that its trace is near trace_n, in units of 2^-6 of Cn
    task automatic make_matrix(int vectors, kind_e kind, bit zero[VectorsMax], output longint trace);
      real a_re[VectorsMax][VectorsMax];
      real a_im[VectorsMax][VectorsMax];
      real weight[VectorsMax];
      real m_re[VectorsMax][VectorsMax];
      real m_im[VectorsMax][VectorsMax];
      real total;
      real scale;
      int columns;
      columns = kind == Deficient ? $urandom_range(vectors - 1, 1) : vectors;
      foreach (a_re[i, j]) begin
        a_re[i][j] = gauss();
        a_im[i][j] = gauss();
      end
      foreach (weight[j]) begin
        weight[j] = kind == Spread ? 10.0 ** (-real'($urandom_range(60)) / 10.0) : 1.0;
        if (j >= columns) weight[j] = 0.0;
      end
      total = 0.0;
      foreach (m_re[i, j]) begin
        m_re[i][j] = 0.0;
        m_im[i][j] = 0.0;
        if (kind == Diagonal) begin
          if (i == j) m_re[i][j] = weight[$urandom_range(vectors - 1)] * (0.5 + real'($urandom_range(100)) / 100.0);
        end else begin
          for (int c = 0; c < VectorsMax; c++) begin
            m_re[i][j] += weight[c] * (a_re[i][c] * a_re[j][c] + a_im[i][c] * a_im[j][c]);
            m_im[i][j] += weight[c] * (a_im[i][c] * a_re[j][c] - a_re[i][c] * a_im[j][c]);
          end
        end
      end
      for (int i = 0; i < vectors; i++) if (!zero[i]) total += m_re[i][i];
      scale = total > 0.0 ? TraceScale * (1.0 + real'($urandom_range(99)) / 100.0) / total : 0.0;
      trace = 0;
      foreach (h_re[i, j]) begin
        if (kind == AllZero || zero[i] || zero[j] || i >= vectors || j >= vectors) begin
          // zeroed rows carry noise, which the unit must ignore
          h_re[i][j] = zero[i] || zero[j] ? longint'($urandom_range(1000)) - 500 : 0;
          h_im[i][j] = zero[i] || zero[j] ? longint'($urandom_range(1000)) - 500 : 0;
          if (kind == AllZero) begin
            h_re[i][j] = 0;
            h_im[i][j] = 0;
          end
        end else begin
          h_re[i][j] = longint'(m_re[i][j] * scale * 64.0);
          h_im[i][j] = i == j ? 0 : longint'(m_im[i][j] * scale * 64.0);
        end
      end
      if (kind != AllZero) begin
        for (int i = 0; i < vectors; i++) if (!zero[i]) trace += h_re[i][i];
        trace = (trace + 32) >>> 6;
        if (trace < TraceLow) trace = TraceLow;
        if (trace > TraceHigh) trace = TraceHigh;
      end
    endtask

    function automatic cfi_ecf_cfg_t random_cfg(int vectors);
      cfi_ecf_cfg_t cfg;
      int high;
      cfg = CfgReset;
      cfg.vectors = VectorsW'(vectors);
      cfg.rank_mode = $urandom_range(1) ? RankAdaptive : RankFixed;
      cfg.rank = RankW'($urandom_range(vectors - 2));
      high = $urandom_range(vectors - 2);
      cfg.rank_max = RankW'(high);
      cfg.rank_min = RankW'($urandom_range(high));
      cfg.tau = TauW'($urandom_range(3) == 0 ? $urandom() : (1 << $urandom_range(15)));
      return cfg;
    endfunction

    function automatic real q_part(logic [QOutW-1:0] part);
      return real'($signed(part)) * 2.0 ** (-QOutFrac);
    endfunction

    // invariants of the returned Q and order in double precision
    task automatic check_invariants(string name, int vectors, bit zero[VectorsMax], bit flagged);
      real q_re[VectorsMax][VectorsMax];
      real q_im[VectorsMax][VectorsMax];
      real hq_re[VectorsMax][VectorsMax];
      real hq_im[VectorsMax][VectorsMax];
      real norm;
      real worst;
      real worst_off;
      bit seen[VectorsMax];
      foreach (q_re[i, j]) begin
        q_re[i][j] = q_part(q_o[i][j][QOutW-1:0]);
        q_im[i][j] = q_part(q_o[i][j][2*QOutW-1:QOutW]);
        if ((i >= vectors || j >= vectors) && q_o[i][j] != '0) fail($sformatf("q_o[%0d][%0d] not zero", i, j));
      end
      norm = 0.0;
      foreach (hq_re[i, j]) begin
        real e_re;
        real e_im;
        bit keep = i < vectors && j < vectors && !zero[i] && !zero[j];
        e_re = !keep ? 0.0 : (i <= j ? real'(h_re[i][j]) : real'(h_re[j][i])) / 64.0;
        e_im = !keep || i == j ? 0.0 : (i <= j ? real'(h_im[i][j]) : -real'(h_im[j][i])) / 64.0;
        norm += e_re * e_re + e_im * e_im;
        hq_re[i][j] = e_re;
        hq_im[i][j] = e_im;
      end
      norm = $sqrt(norm);

      // Q^H Q and Q^H H Q, RITZ in units of 2^6 of Cn
      worst = 0.0;
      worst_off = 0.0;
      for (int a = 0; a < vectors; a++) begin
        for (int b = 0; b < vectors; b++) begin
          real g_re = 0.0;
          real g_im = 0.0;
          real d_re = 0.0;
          real d_im = 0.0;
          real error;
          for (int r = 0; r < vectors; r++) begin
            g_re += q_re[r][a] * q_re[r][b] + q_im[r][a] * q_im[r][b];
            g_im += q_re[r][a] * q_im[r][b] - q_im[r][a] * q_re[r][b];
            for (int s = 0; s < vectors; s++) begin
              real x_re = hq_re[r][s] * q_re[s][b] - hq_im[r][s] * q_im[s][b];
              real x_im = hq_re[r][s] * q_im[s][b] + hq_im[r][s] * q_re[s][b];
              d_re += q_re[r][a] * x_re + q_im[r][a] * x_im;
              d_im += q_re[r][a] * x_im - q_im[r][a] * x_re;
            end
          end
          if (a == b) g_re -= 1.0;
          error = $sqrt(g_re * g_re + g_im * g_im);
          if (error > worst_unitary) worst_unitary = error;
          if (error > UnitaryBound) fail($sformatf("%s K = %0d, (Q^H Q)[%0d][%0d] off by %g", name, vectors, a, b, error));
          if (a == b) begin
            for (int p = 0; p < vectors; p++) begin
              if (order_o[p] == a && !zero[a]) d_re -= 64.0 * real'(ritz_o[p]);
            end
          end
          error = $sqrt(d_re * d_re + d_im * d_im);
          if (error > worst_off) worst_off = error;
        end
      end
      // rounding level on every solve, missed only where the vector file flags the study's result
      worst = worst_off / (RoundingBound * norm + DiagonalFloor);
      if (worst > 1.0) begin
        unconverged++;
        if (flagged) begin
          flagged_misses++;
          $display("%s: Q^H H Q error %g of the rounding level, flagged in the vector file", name, worst);
        end else begin
          fail($sformatf("%s K = %0d, Q^H H Q error %g of the rounding level", name, vectors, worst));
        end
        if ($test$plusargs("dump_unconverged")) begin
          for (int i = 0; i < vectors; i++) begin
            for (int j = i; j < vectors; j++) $display("    (%0d, %0d),", h_re[i][j], h_im[i][j]);
          end
        end
      end else if (flagged) begin
        fail($sformatf("%s is flagged above the rounding level but is within it (%g)", name, worst));
      end
      if (!flagged && worst > worst_rounding) worst_rounding = worst;

      // sorted order, a permutation, active columns first, then by RITZ; equal RITZ may hide a 30-bit
      // difference, so the index order is checked only for inactive columns
      foreach (seen[j]) seen[j] = 1'b0;
      for (int p = 0; p < VectorsMax; p++) seen[order_o[p]] = 1'b1;
      foreach (seen[j]) if (!seen[j]) fail($sformatf("%s order_o is not a permutation, %0d missing", name, j));
      for (int p = 0; p + 1 < VectorsMax; p++) begin
        bit active_a = order_o[p] < vectors && !zero[order_o[p]];
        bit active_b = order_o[p+1] < vectors && !zero[order_o[p+1]];
        if ({active_a, ritz_o[p]} < {active_b, ritz_o[p+1]} ||
            (!active_a && !active_b && order_o[p] > order_o[p+1])) begin
          fail($sformatf("%s sorted positions %0d and %0d out of order", name, p, p + 1));
        end
      end
      if (int'(rank_o) > vectors - 2) fail($sformatf("%s rank %0d above K - 2", name, rank_o));
    endtask

    // writes the triangle of h_re and h_im, starts a solve and waits for done, false on a time-out
    task automatic run_solve(int vectors, bit zero[VectorsMax], longint trace, cfi_ecf_cfg_t cfg, output bit finished);
      int cycles;
      finished = 1'b0;
      for (int j = 0; j < VectorsMax; j++) begin
        for (int i = 0; i <= j; i++) begin
          if (j < vectors || $urandom_range(1)) begin
            h_write_i <= 1'b1;
            h_row_i <= VectorIdxW'(i);
            h_col_i <= VectorIdxW'(j);
            h_re_i <= HW'(h_re[i][j]);
            h_im_i <= HW'(i == j ? longint'($urandom_range(1000)) : h_im[i][j]);
            @(posedge clk_i);
          end
        end
      end
      // a write below the diagonal is ignored
      h_write_i <= 1'b1;
      h_row_i <= 3'd7;
      h_col_i <= 3'd0;
      h_re_i <= HW'(64'h12_3456_789A);
      h_im_i <= HW'(64'h12_3456_789A);
      @(posedge clk_i);
      h_write_i <= 1'b0;

      start_i <= 1'b1;
      foreach (zero[j]) zero_i[j] <= zero[j] || ($urandom_range(1) && j >= vectors);
      trace_i <= TraceNW'(trace);
      cfg_i <= cfg;
      @(posedge clk_i);
      start_i <= 1'b0;
      zero_i <= 'x;
      trace_i <= 'x;
      cycles = 0;
      while (!done_o) begin
        @(posedge clk_i);
        cycles++;
        if (cycles > WatchdogCycles) begin
          fail("no done");
          return;
        end
      end
      finished = 1'b1;
      latency[vectors] = cycles;
      if (cycles != Latency[vectors]) begin
        fail($sformatf("K = %0d: done %0d cycles after start, specified %0d", vectors, cycles, Latency[vectors]));
      end
    endtask

    // bit for bit against the transaction-level model
    task automatic check_model(string name, int vectors, bit zero[VectorsMax], longint trace, cfi_ecf_cfg_t cfg);
      longint in_re[VectorsMax][VectorsMax];
      longint in_im[VectorsMax][VectorsMax];
      foreach (in_re[i, j]) begin
        in_re[i][j] = longint'($signed(HW'(h_re[i][j])));
        in_im[i][j] = longint'($signed(HW'(h_im[i][j])));
      end
      model.step(cfg, vectors, in_re, in_im, zero, trace);
      checks++;
      for (int i = 0; i < VectorsMax; i++) begin
        for (int j = 0; j < VectorsMax; j++) begin
          if ($signed(q_o[i][j][QOutW-1:0]) != model.q_re[i][j] ||
              $signed(q_o[i][j][2*QOutW-1:QOutW]) != model.q_im[i][j]) begin
            fail($sformatf("%s Q[%0d][%0d] = (%0d, %0d), model (%0d, %0d)", name, i, j, $signed(q_o[i][j][QOutW-1:0]),
                           $signed(q_o[i][j][2*QOutW-1:QOutW]), model.q_re[i][j], model.q_im[i][j]));
          end
        end
      end
      for (int p = 0; p < VectorsMax; p++) begin
        if (int'(order_o[p]) != model.order[p] || ritz_o[p] != model.ritz[p]) begin
          fail($sformatf("%s position %0d: order %0d ritz %0d, model %0d %0d", name, p, order_o[p], ritz_o[p],
                         model.order[p], model.ritz[p]));
        end
      end
      if (int'(zero_count_o) != model.zero_count || int'(rank_o) != model.rank) begin
        fail($sformatf("%s zeroed %0d rank %0d, model %0d %0d", name, zero_count_o, rank_o, model.zero_count,
                       model.rank));
      end
    endtask

    // bit for bit against the results of the vector file
    task automatic check_expected(string name);
      checks++;
      for (int i = 0; i < VectorsMax; i++) begin
        for (int j = 0; j < VectorsMax; j++) begin
          if ($signed(q_o[i][j][QOutW-1:0]) != expect_q_re[i][j] ||
              $signed(q_o[i][j][2*QOutW-1:QOutW]) != expect_q_im[i][j]) begin
            fail($sformatf("%s Q[%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", name, i, j,
                           $signed(q_o[i][j][QOutW-1:0]), $signed(q_o[i][j][2*QOutW-1:QOutW]), expect_q_re[i][j],
                           expect_q_im[i][j]));
          end
        end
      end
      for (int p = 0; p < VectorsMax; p++) begin
        if (int'(order_o[p]) != expect_order[p] || longint'(ritz_o[p]) != expect_ritz[p]) begin
          fail($sformatf("%s position %0d: order %0d ritz %0d, expected %0d %0d", name, p, order_o[p], ritz_o[p],
                         expect_order[p], expect_ritz[p]));
        end
      end
      if (int'(zero_count_o) != expect_zero_count || int'(rank_o) != expect_rank) begin
        fail($sformatf("%s zeroed %0d rank %0d, expected %0d %0d", name, zero_count_o, rank_o, expect_zero_count,
                       expect_rank));
      end
    endtask

    task automatic run_random(int vectors, kind_e kind);
      bit zero[VectorsMax];
      longint trace;
      cfi_ecf_cfg_t cfg;
      string name;
      bit finished;
      int zeroed;

      foreach (zero[j]) zero[j] = 1'b0;
      if (kind != AllZero && $urandom_range(3) == 0) begin
        zeroed = $urandom_range(vectors - 1, 1);
        for (int n = 0; n < zeroed; n++) zero[$urandom_range(vectors - 1)] = 1'b1;
      end
      make_matrix(vectors, kind, zero, trace);
      cfg = random_cfg(vectors);
      name = $sformatf("random K = %0d %s", vectors, kind.name());
      run_solve(vectors, zero, trace, cfg, finished);
      if (!finished) return;
      if (use_model) check_model(name, vectors, zero, trace, cfg);
      if (kind == AllZero && rank_o != '0) fail("zero trace with a nonzero rank");
      check_invariants(name, vectors, zero, 1'b0);
    endtask

    // cases of the vector file, a flagged case (flag 1) misses the rounding level in the study
    task automatic run_file(string path);
      int fd;
      string line;
      string key;
      string kind;
      int index;
      int vectors;
      int flag;
      int values[8];
      longint trace;
      longint re;
      longint im;
      int i;
      int j;
      bit zero[VectorsMax];
      cfi_ecf_cfg_t cfg;
      bit finished;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open the vector file %s", path));
        return;
      end
      while ($fgets(line, fd) != 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        void'($sscanf(line, "%s", key));
        if (key == "case") begin
          if ($sscanf(line, "case %d %d %s %d", index, vectors, kind, flag) != 4) fail({"bad line: ", line});
          foreach (h_re[a, b]) begin
            h_re[a][b] = 0;
            h_im[a][b] = 0;
            expect_q_re[a][b] = 0;
            expect_q_im[a][b] = 0;
          end
        end else if (key == "cfg") begin
          if ($sscanf(line, "cfg %d %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4], trace) != 6)
            fail({"bad line: ", line});
          cfg = CfgReset;
          cfg.vectors = VectorsW'(vectors);
          cfg.rank_mode = values[0] != 0 ? RankAdaptive : RankFixed;
          cfg.rank = RankW'(values[1]);
          cfg.rank_min = RankW'(values[2]);
          cfg.rank_max = RankW'(values[3]);
          cfg.tau = TauW'(values[4]);
        end else if (key == "zero") begin
          if ($sscanf(line, "zero %d %d %d %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4],
                      values[5], values[6], values[7]) != 8)
            fail({"bad line: ", line});
          foreach (zero[z]) zero[z] = values[z] != 0;
        end else if (key == "h") begin
          if ($sscanf(line, "h %d %d %d %d", i, j, re, im) != 4) fail({"bad line: ", line});
          h_re[i][j] = re;
          h_im[i][j] = im;
        end else if (key == "q") begin
          if ($sscanf(line, "q %d %d %d %d", i, j, re, im) != 4) fail({"bad line: ", line});
          expect_q_re[i][j] = re;
          expect_q_im[i][j] = im;
        end else if (key == "order") begin
          if ($sscanf(line, "order %d %d %d %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4],
                      values[5], values[6], values[7]) != 8)
            fail({"bad line: ", line});
          foreach (expect_order[p]) expect_order[p] = values[p];
        end else if (key == "ritz") begin
          if ($sscanf(line, "ritz %d %d %d %d %d %d %d %d", values[0], values[1], values[2], values[3], values[4],
                      values[5], values[6], values[7]) != 8)
            fail({"bad line: ", line});
          foreach (expect_ritz[p]) expect_ritz[p] = longint'(values[p]);
        end else if (key == "result") begin
          if ($sscanf(line, "result %d %d", expect_zero_count, expect_rank) != 2) fail({"bad line: ", line});
        end else if (key == "end") begin
          string name = $sformatf("case %0d K = %0d %s", index, vectors, kind);
          // zeroed rows and columns carry full-range noise, which the unit must ignore
          foreach (h_re[a, b]) begin
            if (a <= b && b < vectors && (zero[a] || zero[b])) begin
              h_re[a][b] = longint'($signed(HW'({$urandom(), $urandom()})));
              h_im[a][b] = longint'($signed(HW'({$urandom(), $urandom()})));
            end
          end
          run_solve(vectors, zero, trace, cfg, finished);
          if (!finished) break;
          check_expected(name);
          if (use_model) check_model(name, vectors, zero, trace, cfg);
          check_invariants(name, vectors, zero, flag != 0);
          file_cases++;
        end else begin
          fail({"bad line: ", line});
        end
      end
      $fclose(fd);
      if (file_cases == 0) fail($sformatf("no case in the vector file %s", path));
    endtask

  endclass

  bench_steps bench = new();

  initial begin
    for (int i = 0; i <= 192; i++) begin
      seed_table[i] = longint'($floor((2.0 ** 24) / $sqrt(real'(i + 64) / 64.0) + 0.5));
    end
    rst_ni = 1'b0;
    rsqrt_valid_i = 1'b0;
    rsqrt_x_i = '0;
    h_write_i = 1'b0;
    h_row_i = '0;
    h_col_i = '0;
    h_re_i = '0;
    h_im_i = '0;
    start_i = 1'b0;
    zero_i = '0;
    trace_i = '0;
    cfg_i = CfgReset;
    use_model = $test$plusargs("model");
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "dv/ecf/tests/cases/jacobi_vectors.txt";
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    if (!$test$plusargs("skip_rsqrt")) bench.run_rsqrt();
    $display("rsqrt: %0d results, worst relative error 2^%0.2f", checks, $ln(worst_rsqrt) / $ln(2.0));

    // random matrices, against the model only with +model
    for (int vectors = VectorsMin; vectors <= VectorsMax; vectors++) begin
      bench.run_random(vectors, AllZero);
      bench.run_random(vectors, Diagonal);
      bench.run_random(vectors, Deficient);
      for (int n = 0; n < RandomCases / 4; n++) begin
        bench.run_random(vectors, n % 2 == 0 ? FullRank : Spread);
      end
    end

    bench.run_file(vector_path);

    for (int vectors = VectorsMin; vectors <= VectorsMax; vectors++) begin
      $display("K = %0d: done %0d cycles after start", vectors, latency[vectors]);
    end
    $display("%0d vector file cases, %0d solves above the rounding level, %0d of them flagged in the file", file_cases,
             unconverged, flagged_misses);
    $display("worst Q^H H Q error of the solves not flagged %g of the rounding level", worst_rounding);
    $display("worst |Q^H Q - I| %g", worst_unitary);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
