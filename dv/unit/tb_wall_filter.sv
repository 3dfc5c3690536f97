module tb_wall_filter;

  import cfi_pkg::*;
  import cfi_model_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int MaxCycles = 3_000_000;
  localparam int FiltMaxValue = (1 << (FiltW - 1)) - 1;
  localparam int ProjectionLatency = 6;
  localparam longint CoefMaxWord = (longint'(1) << (CoefW - 1)) - 1;

  typedef enum int {
    DataRandom,
    DataFullScale,
    DataClutter,
    DataClutterOnly,
    DataExtreme
  } data_kind_e;

  typedef struct {
    bit token;
    cfi_ctx_t ctx;
    bit random_basis;
    bit raw_basis;
    int basis_seed;
    data_kind_e data;
  } descriptor_t;

  typedef struct {
    cfi_sample_mark_t mark;
    cfi_ctx_t ctx;
    int yi;
    int yq;
  } expected_t;

  logic clk_i = 1'b0;
  logic rst_ni;

  logic s_valid_i;
  logic s_ready_o;
  cfi_sample_beat_t s_beat_i;
  logic proj_coef_read_o;
  logic [CoefAddrW-1:0] proj_coef_addr_o;
  logic [CoefRowW-1:0] proj_coef_data_i;
  logic sub_coef_read_o;
  logic [CoefAddrW-1:0] sub_coef_addr_o;
  logic [CoefRowW-1:0] sub_coef_data_i;
  logic page_release_o;
  logic page_release_page_o;
  logic m_valid_o;
  logic m_ready_i;
  cfi_filt_beat_t m_beat_o;

  always #1 clk_i = ~clk_i;

  cfi_wall_filter dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .s_valid_i           (s_valid_i),
    .s_ready_o           (s_ready_o),
    .s_beat_i            (s_beat_i),
    .proj_coef_read_o    (proj_coef_read_o),
    .proj_coef_addr_o    (proj_coef_addr_o),
    .proj_coef_data_i    (proj_coef_data_i),
    .sub_coef_read_o     (sub_coef_read_o),
    .sub_coef_addr_o     (sub_coef_addr_o),
    .sub_coef_data_i     (sub_coef_data_i),
    .page_release_o      (page_release_o),
    .page_release_page_o (page_release_page_o),
    .m_valid_o           (m_valid_o),
    .m_ready_i           (m_ready_i),
    .m_beat_o            (m_beat_o)
  );

  // handshake rules
  `include "cfi_unit_ports.svh"
  `CFI_ASSERT_KNOWN(ReleaseKnown, page_release_o)
  `CFI_ASSERT(OutDataKnown, m_valid_o |-> !$isunknown(m_beat_o.mark))
  `CFI_ASSERT(ProjAddrKnown, proj_coef_read_o |-> !$isunknown(proj_coef_addr_o))
  `CFI_ASSERT(SubAddrKnown, sub_coef_read_o |-> !$isunknown(sub_coef_addr_o))

  // coefficient store, two read ports of two cycles
  logic [CoefRowW-1:0] coef_mem[2**CoefAddrW];
  logic [CoefRowW-1:0] proj_stage, sub_stage;

  always_ff @(posedge clk_i) begin
    proj_stage <= proj_coef_read_o ? coef_mem[proj_coef_addr_o] : random_bits();
    proj_coef_data_i <= proj_stage;
    sub_stage <= sub_coef_read_o ? coef_mem[sub_coef_addr_o] : random_bits();
    sub_coef_data_i <= sub_stage;
  end

  cfi_filter_model model = new();
  descriptor_t plan[$];
  expected_t expected[$];
  int holds[2];
  int release_pages[$];
  int released;
  int pushed_descriptors;
  int groups_done;
  int errors;
  int ensembles_checked;
  int outputs_checked;
  int cycle;
  int last_progress;
  int free_page_reads;
  int saturated_outputs;
  bit count_stalls;
  int stall_cycles;
  int ready_percent = 100;
  real worst_orthogonality_margin = 1.0e9;
  real worst_clutter_residue;
  string loaded_key[2] = '{"", ""};

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // basis construction
  function automatic void orthonormalise(int ensemble, int count, ref real basis[BasisMax][EnsMax]);
    for (int k = 0; k < count; k++) begin
      for (int pass = 0; pass < 2; pass++) begin
        for (int j = 0; j < k; j++) begin
          real dot = 0.0;
          for (int n = 0; n < ensemble; n++) dot += basis[k][n] * basis[j][n];
          for (int n = 0; n < ensemble; n++) basis[k][n] -= dot * basis[j][n];
        end
      end
      begin
        real norm = 0.0;
        for (int n = 0; n < ensemble; n++) norm += basis[k][n] * basis[k][n];
        norm = $sqrt(norm);
        for (int n = 0; n < ensemble; n++) basis[k][n] /= norm;
      end
    end
  endfunction

  function automatic real gaussian(ref int unsigned seed);
    real sum = 0.0;
    for (int i = 0; i < 12; i++) begin
      seed = seed * 1103515245 + 12345;
      sum += real'(seed >> 16) / 65536.0;
    end
    return sum - 6.0;
  endfunction

  function automatic string basis_key(descriptor_t d);
    return $sformatf("%0d/%0d/%0d/%0d/%0d", d.ctx.cfg.ensemble, d.ctx.cfg.order, d.random_basis, d.raw_basis,
                     d.random_basis || d.raw_basis ? d.basis_seed : 0);
  endfunction

  task automatic load_basis(descriptor_t d);
    real basis[BasisMax][EnsMax];
    int ensemble = int'(d.ctx.cfg.ensemble);
    int count = int'(d.ctx.cfg.order) + 1;
    int page = int'(d.ctx.cfg.page);
    int unsigned seed = d.basis_seed;
    for (int k = 0; k < BasisMax; k++) begin
      for (int n = 0; n < EnsMax; n++) begin
        real t = (real'(n) - real'(ensemble - 1) / 2.0) / real'(ensemble);
        basis[k][n] = d.random_basis ? gaussian(seed) : t ** k;
      end
    end
    orthonormalise(ensemble, count, basis);
    for (int k = 0; k < BasisMax; k++) begin
      for (int n = 0; n < EnsMax; n++) begin
        longint word;
        // unused entries get garbage, they must never reach the result
        if (d.raw_basis) begin
          // any words at all, so both saturations can act
          case ($urandom_range(3))
            0: word = CoefMaxWord;
            1: word = -CoefMaxWord - 1;
            default: word = longint'($signed($urandom()));
          endcase
        end else if (k < count && n < ensemble) begin
          word = longint'(basis[k][n] * 2.0 ** CoefFrac);
          if (word > CoefMaxWord) word = CoefMaxWord;
          if (word < -CoefMaxWord - 1) word = -CoefMaxWord - 1;
        end else begin
          word = longint'($signed($urandom()));
        end
        coef_mem[{page[0], n[EnsIdxW-1:0]}][CoefW*k+:CoefW] = word[CoefW-1:0];
        model.write_coef(page, k, n, int'(word));
      end
    end
    loaded_key[page] = basis_key(d);
  endtask

  // sample data
  function automatic int clip16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic void make_ensemble(descriptor_t d, ref int xi[], ref int xq[]);
    int ensemble = int'(d.ctx.cfg.ensemble);
    int order = int'(d.ctx.cfg.order);
    xi = new[ensemble];
    xq = new[ensemble];
    case (d.data)
      DataRandom: begin
        int scale = 1 << ($urandom_range(15, 1));
        foreach (xi[n]) begin
          xi[n] = $urandom_range(2 * scale - 1) - scale;
          xq[n] = $urandom_range(2 * scale - 1) - scale;
        end
      end
      DataFullScale: begin
        foreach (xi[n]) begin
          xi[n] = $urandom_range(65535) - 32768;
          xq[n] = $urandom_range(65535) - 32768;
        end
      end
      DataExtreme: begin
        int pattern = $urandom_range(3);
        foreach (xi[n]) begin
          case (pattern)
            0: begin xi[n] = -32768; xq[n] = -32768; end
            1: begin xi[n] = 32767; xq[n] = -32768; end
            2: begin xi[n] = (n % 2) ? 32767 : -32768; xq[n] = (n % 2) ? -32768 : 32767; end
            default: begin xi[n] = 0; xq[n] = 0; end
          endcase
        end
      end
      DataClutterOnly: begin
        // an integer polynomial lies exactly in the span of the polynomial basis
        int half = ensemble / 2;
        longint coeff_i[BasisMax], coeff_q[BasisMax];
        for (int k = 0; k <= order; k++) begin
          longint limit = 32767 / ((order + 1) * longint'(half) ** k);
          coeff_i[k] = longint'($urandom_range(2 * limit)) - limit;
          coeff_q[k] = longint'($urandom_range(2 * limit)) - limit;
        end
        for (int n = 0; n < ensemble; n++) begin
          longint t = n - half;
          longint value_i = 0, value_q = 0;
          for (int k = 0; k <= order; k++) begin
            value_i += coeff_i[k] * t ** k;
            value_q += coeff_q[k] * t ** k;
          end
          xi[n] = clip16(value_i);
          xq[n] = clip16(value_q);
        end
      end
      default: begin
        // full-scale polynomial clutter with a little noise on top
        real coeff_i[BasisMax], coeff_q[BasisMax];
        real values_i[EnsMax], values_q[EnsMax];
        real peak = 1.0;
        for (int k = 0; k <= order; k++) begin
          coeff_i[k] = real'(int'($urandom_range(2000)) - 1000);
          coeff_q[k] = real'(int'($urandom_range(2000)) - 1000);
        end
        for (int n = 0; n < ensemble; n++) begin
          real t = (real'(n) - real'(ensemble - 1) / 2.0) / real'(ensemble);
          values_i[n] = 0.0;
          values_q[n] = 0.0;
          for (int k = 0; k <= order; k++) begin
            values_i[n] += coeff_i[k] * t ** k;
            values_q[n] += coeff_q[k] * t ** k;
          end
          if (absolute(values_i[n]) > peak) peak = absolute(values_i[n]);
          if (absolute(values_q[n]) > peak) peak = absolute(values_q[n]);
        end
        for (int n = 0; n < ensemble; n++) begin
          xi[n] = clip16(longint'(values_i[n] * 32700.0 / peak) + $urandom_range(64) - 32);
          xq[n] = clip16(longint'(values_q[n] * 32700.0 / peak) + $urandom_range(64) - 32);
        end
      end
    endcase
  endfunction

  // snapshot of one ensemble for the checks on the output side
  class ensemble_check;
    int ensemble;
    int order;
    bit clutter_only;
    bit orthonormal;
    int basis[BasisMax][EnsMax];
    longint ci[BasisMax];
    longint cq[BasisMax];
    int yi[$];
    int yq[$];
  endclass

  ensemble_check checks[$];

  // orthogonality of one filtered component against the loaded basis
  function automatic void check_orthogonality(ensemble_check e, longint c[BasisMax], int y[$]);
    for (int k = 0; k <= e.order; k++) begin
      cfi_wide_t dot = 0;
      real bound = (0.5 / 2.0 ** ProjFrac);
      real abs_sum = 0.0;
      real measured;
      for (int n = 0; n < e.ensemble; n++) begin
        dot += cfi_wide_t'(e.basis[k][n]) * cfi_wide_t'(y[n]);
        abs_sum += absolute(real'(e.basis[k][n])) / 2.0 ** CoefFrac;
      end
      bound += (0.5 / 2.0 ** FiltFrac) * abs_sum;
      for (int j = 0; j <= e.order; j++) begin
        // products of two words reach 2^62, so the sum needs more than a longint
        cfi_wide_t gram = 0;
        for (int n = 0; n < e.ensemble; n++) gram += cfi_wide_t'(e.basis[k][n]) * cfi_wide_t'(e.basis[j][n]);
        if (j == k) gram -= cfi_wide_t'(1) <<< (2 * CoefFrac);
        bound += absolute(real'(c[j]) / 2.0 ** ProjFrac) * absolute(real'(gram)) / 2.0 ** (2 * CoefFrac);
      end
      measured = absolute(real'(dot)) / 2.0 ** (CoefFrac + FiltFrac);
      if (bound - measured < worst_orthogonality_margin) worst_orthogonality_margin = bound - measured;
      if (measured > bound)
        fail($sformatf("orthogonality: E=%0d order=%0d k=%0d |b.y| = %g LSB above bound %g", e.ensemble,
                       e.order, k, measured, bound));
    end
  endfunction

  // clutter lying in the basis span leaves only the rounding residue
  function automatic void check_clutter_residue(ensemble_check e, int y[$]);
    for (int n = 0; n < e.ensemble; n++) begin
      real bound = (0.5 / 2.0 ** FiltFrac);
      real residue = absolute(real'(y[n])) / 2.0 ** FiltFrac;
      for (int k = 0; k <= e.order; k++) begin
        bound += (0.5 / 2.0 ** ProjFrac) * absolute(real'(e.basis[k][n])) / 2.0 ** CoefFrac;
        // leakage of the span through the quantised basis, at most half a basis LSB per word
        bound += (0.5 / 2.0 ** CoefFrac) * (real'(e.ensemble) * 32768.0 + 2.0 ** 17.5);
      end
      if (residue > worst_clutter_residue) worst_clutter_residue = residue;
      if (residue > bound)
        fail($sformatf("clutter residue %g LSB above %g at E=%0d order=%0d n=%0d", residue, bound, e.ensemble,
                       e.order, n));
    end
  endfunction

  // plan of descriptors
  function automatic cfi_ctx_t random_ctx(int ensemble, int order, int gates, int beams);
    cfi_ctx_t ctx;
    ctx = random_bits();
    ctx.cfg.ensemble = EnsW'(ensemble);
    ctx.cfg.order = OrderW'(order);
    ctx.cfg.page = 1'($urandom_range(1));
    ctx.cfg.gates = GateW'(gates);
    ctx.cfg.beams = BeamW'(beams);
    ctx.dropped = 1'b0;
    ctx.aborted = 1'b0;
    return ctx;
  endfunction

  function automatic void add_group(int ensemble, int order, int gates, int beams, bit random_basis,
                                    data_kind_e data);
    descriptor_t d;
    d.token = 1'b0;
    d.ctx = random_ctx(ensemble, order, gates, beams);
    d.random_basis = random_basis;
    d.raw_basis = 1'b0;
    d.basis_seed = $urandom_range(3);
    d.data = data;
    plan.push_back(d);
  endfunction

  function automatic void add_token();
    descriptor_t d;
    d.token = 1'b1;
    d.ctx = random_ctx(4 + $urandom_range(28), 0, 16, 1);
    d.ctx.dropped = 1'b1;
    d.ctx.aborted = 1'($urandom_range(1));
    d.random_basis = 1'b0;
    d.raw_basis = 1'b0;
    d.basis_seed = 0;
    d.data = DataRandom;
    plan.push_back(d);
  endfunction

  function automatic void build_plan();
    // every legal ensemble length and order, polynomial and random bases
    for (int ensemble = EnsMin; ensemble <= EnsMax; ensemble++) begin
      for (int order = 0; order <= OrderMax && order + 2 <= ensemble; order++) begin
        data_kind_e kind = data_kind_e'($urandom_range(4));
        add_group(ensemble, order, GateMin, 1, 1'b0, kind);
        if ($urandom_range(3) == 0) add_token();
      end
    end
    for (int ensemble = EnsMin; ensemble <= EnsMax; ensemble += 4) begin
      add_group(ensemble, ensemble >= 6 ? 4 : ensemble - 2, GateMin, 1, 1'b0, DataClutterOnly);
      add_group(ensemble, $urandom_range(ensemble >= 6 ? 4 : ensemble - 2), GateMin, 1, 1'b1, DataFullScale);
    end

    // larger groups, back-to-back tokens, random everything
    for (int i = 0; i < 24; i++) begin
      int ensemble = EnsMin + $urandom_range(EnsMax - EnsMin);
      int order = $urandom_range(ensemble - 2 < OrderMax ? ensemble - 2 : OrderMax);
      add_group(ensemble, order, GateMin + $urandom_range(24), 1 + $urandom_range(3), 1'($urandom_range(1)),
                data_kind_e'($urandom_range(4)));
      repeat ($urandom_range(2)) add_token();
    end
    // words that are not an orthonormal basis drive c and y into saturation
    for (int i = 0; i < 6; i++) begin
      add_group(i < 3 ? EnsMax : EnsMin + 4 * i, OrderMax, GateMin, 1, 1'b0,
                i % 2 ? DataExtreme : DataFullScale);
      plan[$].raw_basis = 1'b1;
      plan[$].basis_seed = 100 + i;
    end
    add_group(EnsMin, 2, GateMin, 2, 1'b0, DataClutterOnly);
    add_group(EnsMax, 0, GateMin, 2, 1'b0, DataClutterOnly);
    add_token();
  endfunction

  task automatic drive_descriptor(descriptor_t d);
    cfi_sample_beat_t beat;
    int page = int'(d.ctx.cfg.page);

    // rewrite a page only once no descriptor holds it
    if (!d.token && loaded_key[page] != basis_key(d)) begin
      if (holds[page] != 0) s_valid_i <= 1'b0;
      while (holds[page] != 0) @(posedge clk_i);
      load_basis(d);
    end
    holds[page]++;
    release_pages.push_back(page);
    pushed_descriptors++;

    if (d.token) begin
      expected_t e;
      beat = '0;
      beat.mark.token = 1'b1;
      beat.ctx = d.ctx;
      beat.iq = cfi_iq_t'($urandom());
      e.mark = beat.mark;
      e.ctx = d.ctx;
      expected.push_back(e);
      drive_beat(beat);
      return;
    end

    for (int b = 0; b < int'(d.ctx.cfg.beams); b++) begin
      for (int g = 0; g < int'(d.ctx.cfg.gates); g++) begin
        int xi[], xq[], yi[], yq[];
        int ensemble = int'(d.ctx.cfg.ensemble);
        make_ensemble(d, xi, xq);
        model.run(ensemble, int'(d.ctx.cfg.order), page, xi, xq, yi, yq);
        begin
          ensemble_check e = new();
          e.ensemble = ensemble;
          e.order = int'(d.ctx.cfg.order);
          e.clutter_only = d.data == DataClutterOnly && !d.random_basis && !d.raw_basis;
          e.orthonormal = !d.raw_basis;
          for (int k = 0; k <= e.order; k++) begin
            for (int n = 0; n < ensemble; n++) e.basis[k][n] = model.coef[page][k][n];
            e.ci[k] = model.project(ensemble, page, k, xi);
            e.cq[k] = model.project(ensemble, page, k, xq);
          end
          checks.push_back(e);
        end
        for (int n = 0; n < ensemble; n++) begin
          expected_t e;
          beat = '0;
          beat.mark.first_line = (b == 0);
          beat.mark.last_line = (b == int'(d.ctx.cfg.beams) - 1);
          beat.mark.first_gate = (g == 0);
          beat.mark.last_gate = (g == int'(d.ctx.cfg.gates) - 1);
          beat.mark.first_sample = (n == 0);
          beat.mark.last_sample = (n == ensemble - 1);
          // context is only defined on the group's first beat
          beat.ctx = random_bits();
          if (b == 0 && g == 0 && n == 0) beat.ctx = d.ctx;
          beat.iq.i = SampleW'(xi[n]);
          beat.iq.q = SampleW'(xq[n]);
          e.mark = beat.mark;
          e.ctx = d.ctx;
          e.yi = yi[n];
          e.yq = yq[n];
          expected.push_back(e);
          drive_beat(beat);
        end
      end
    end
  endtask

  // input stalls at full rate: none at a fixed E, one bounded stall when E drops
  function automatic descriptor_t rate_group(int ensemble, int order, int page);
    descriptor_t d;
    d.token = 1'b0;
    d.ctx = random_ctx(ensemble, order, GateMin + 8, 2);
    d.ctx.cfg.page = 1'(page);
    d.random_basis = 1'b0;
    d.raw_basis = 1'b0;
    d.basis_seed = 0;
    d.data = DataRandom;
    return d;
  endfunction

  task automatic check_rate();
    int ensembles[$] = '{4, 5, 8, 17, 32};
    int fixed_stalls;
    ready_percent = 100;
    gap_percent = 0;
    foreach (ensembles[i]) begin
      descriptor_t first = rate_group(ensembles[i], 0, i % 2);
      drive_descriptor(first);
      stall_cycles = 0;
      count_stalls = 1'b1;
      repeat (3) drive_descriptor(rate_group(ensembles[i], 0, i % 2));
      count_stalls = 1'b0;
      fixed_stalls += stall_cycles;
      $display("wall filter: E=%0d at full rate, %0d stall cycles", ensembles[i], stall_cycles);
    end
    if (fixed_stalls != 0) fail($sformatf("%0d input stall cycles at a fixed E", fixed_stalls));

    // one stall of at most E_old plus the projection latency is allowed
    drive_descriptor(rate_group(EnsMax, 0, 0));
    stall_cycles = 0;
    count_stalls = 1'b1;
    drive_descriptor(rate_group(EnsMax, 0, 0));
    repeat (3) drive_descriptor(rate_group(EnsMin, 0, 0));
    count_stalls = 1'b0;
    $display("wall filter: E=%0d to E=%0d at full rate, %0d stall cycles, limit %0d", EnsMax, EnsMin,
             stall_cycles, EnsMax + ProjectionLatency);
    if (stall_cycles > EnsMax + ProjectionLatency)
      fail($sformatf("%0d stall cycles when E drops, limit %0d", stall_cycles, EnsMax + ProjectionLatency));
  endtask

  // monitor
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (m_valid_o && m_ready_i) begin
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail("output beat with nothing expected");
        end else begin
          automatic expected_t e = expected.pop_front();
          outputs_checked++;
          if (m_beat_o.mark !== e.mark)
            fail($sformatf("beat %0d: mark %b, expected %b", outputs_checked, m_beat_o.mark, e.mark));
          if ((e.mark.token || (e.mark.first_line && e.mark.first_gate && e.mark.first_sample))
              && m_beat_o.ctx !== e.ctx)
            fail($sformatf("beat %0d: context differs", outputs_checked));
          if (e.mark.token && m_beat_o.y !== '0)
            fail($sformatf("beat %0d: token carries data %h", outputs_checked, m_beat_o.y));
          if (!e.mark.token && (e.yi == FiltMaxValue || e.yi == -FiltMaxValue - 1)) saturated_outputs++;
          if (!e.mark.token) begin
            checks[0].yi.push_back(int'(m_beat_o.y.i));
            checks[0].yq.push_back(int'(m_beat_o.y.q));
            if (e.mark.last_sample) begin
              automatic ensemble_check c = checks.pop_front();
              if (c.orthonormal) begin
                check_orthogonality(c, c.ci, c.yi);
                check_orthogonality(c, c.cq, c.yq);
              end
              if (c.clutter_only) begin
                check_clutter_residue(c, c.yi);
                check_clutter_residue(c, c.yq);
              end
              ensembles_checked++;
            end
          end
          if (!e.mark.token && (int'(m_beat_o.y.i) !== e.yi || int'(m_beat_o.y.q) !== e.yq))
            fail($sformatf("beat %0d: y = (%0d, %0d), expected (%0d, %0d) at E=%0d order=%0d",
                           outputs_checked, m_beat_o.y.i, m_beat_o.y.q, e.yi, e.yq, e.ctx.cfg.ensemble,
                           e.ctx.cfg.order));
        end
      end

      if (page_release_o) begin
        if (release_pages.size() == 0) begin
          fail("page release with no descriptor held");
        end else begin
          automatic int page = release_pages.pop_front();
          if (int'(page_release_page_o) != page)
            fail($sformatf("page release %0d for page %0d, expected page %0d", released, page_release_page_o, page));
          holds[page]--;
          released++;
        end
      end

      // reads of a free page are counted only, because a read whose data is never used is harmless
      if (proj_coef_read_o && holds[proj_coef_addr_o[CoefAddrW-1]] == 0) free_page_reads++;
      if (sub_coef_read_o && holds[sub_coef_addr_o[CoefAddrW-1]] == 0) free_page_reads++;

      if (count_stalls && s_valid_i && !s_ready_o) stall_cycles++;
      m_ready_i <= ($urandom_range(99) < ready_percent);

      if (expected.size() == 0 && release_pages.size() == 0) last_progress = cycle;
      if (cycle - last_progress > WatchdogCycles) begin
        $error("watchdog: no output for %0d cycles, %0d beats expected", WatchdogCycles, expected.size());
        $display("TEST FAILED");
        $finish;
      end
      if (cycle > MaxCycles) begin
        $error("cycle limit reached");
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    int phase_count;
    s_valid_i = 1'b0;
    s_beat_i = '0;
    m_ready_i = 1'b0;
    rst_ni = 1'b0;
    foreach (coef_mem[a]) coef_mem[a] = random_bits();
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    build_plan();
    phase_count = plan.size();
    $display("wall filter: %0d descriptors", phase_count);
    foreach (plan[i]) begin
      // flow control changes every few descriptors: free running, then gaps and backpressure
      case ((i / 8) % 4)
        0: begin ready_percent = 100; gap_percent = 0; end
        1: begin ready_percent = 60; gap_percent = 0; end
        2: begin ready_percent = 100; gap_percent = 30; end
        default: begin ready_percent = 35; gap_percent = 50; end
      endcase
      drive_descriptor(plan[i]);
    end

    check_rate();
    s_valid_i <= 1'b0;
    ready_percent = 100;
    while (expected.size() != 0 || release_pages.size() != 0) @(posedge clk_i);
    repeat (50) @(posedge clk_i);

    if (released != pushed_descriptors)
      fail($sformatf("%0d page releases for %0d descriptors", released, pushed_descriptors));
    $display("wall filter: %0d ensembles, %0d output beats, %0d releases, %0d cycles", ensembles_checked,
             outputs_checked, released, cycle);
    $display("wall filter: %0d coefficient reads of a page no descriptor held", free_page_reads);
    $display("wall filter: %0d outputs at the saturation limits", saturated_outputs);
    $display("wall filter: worst orthogonality margin %g LSB, worst clutter residue %g LSB",
             worst_orthogonality_margin, worst_clutter_residue);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
