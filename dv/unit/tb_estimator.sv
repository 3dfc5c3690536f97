module tb_estimator;

  import cfi_pkg::*;
  import cfi_model_pkg::*;

  localparam int WatchdogCycles = 5000;
  localparam int LineGates = 64;
  localparam int RandomInputs = 60000;
  localparam real Pi = 3.14159265358979323846;

  typedef struct {
    cfi_wide_t r0;
    cfi_wide_t re;
    cfi_wide_t im;
    int taps;
  } input_t;

  // squares of 73-bit values
  typedef bit [2*SumW+1:0] square_t;

  typedef struct {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    cfi_ctx_t ctx;
    input_t value;
    int phase;
    int power;
    int variance;
  } expected_t;

  logic clk_i = 1'b0;
  logic rst_ni;
  logic s_valid_i;
  logic s_ready_o;
  cfi_sum_beat_t s_beat_i;
  logic m_valid_o;
  logic m_ready_i;
  cfi_est_beat_t m_beat_o;

  always #1 clk_i = ~clk_i;

  cfi_estimator dut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .s_valid_i (s_valid_i),
    .s_ready_o (s_ready_o),
    .s_beat_i  (s_beat_i),
    .m_valid_o (m_valid_o),
    .m_ready_i (m_ready_i),
    .m_beat_o  (m_beat_o)
  );

  // handshake rules
  `include "cfi_unit_ports.svh"
  `CFI_ASSERT(OutDataKnown, m_valid_o |-> !$isunknown(m_beat_o))

  cfi_est_model model = new();
  input_t pending[$];
  expected_t expected[$];
  int errors;
  int cycle;
  int last_progress;
  int beats_out;
  int line_count;
  int ready_percent = 100;
  int atan_worst;
  int atan_count;
  int power_worst;
  int power_count;
  int variance_worst;
  int variance_count;
  bit full_rate;
  bit count_stalls;
  int stall_cycles;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic cfi_wide_t random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic cfi_wide_t mask_of(int width);
    return (cfi_wide_t'(1) <<< width) - 1;
  endfunction

  // closed forms
  function automatic int wrap_phase(int value);
    return ((value + 2048) & 4095) - 2048;
  endfunction

  function automatic void check_closed_forms(input_t v, int ensemble, int phase, int power, int variance);
    real magnitude;
    if (v.re != 0 || v.im != 0) begin
      int closed = wrap_phase(int'($atan2(real'(v.im), real'(v.re)) * 2048.0 / Pi));
      int error = wrap_phase(phase - closed);
      if (error < 0) error = -error;
      atan_count++;
      if (error > atan_worst) atan_worst = error;
      if (error > 1)
        fail($sformatf("phase %0d, closed form %0d for R1 = (%0d, %0d)", phase, closed, v.re, v.im));
    end
    if (v.r0 > 0) begin
      real mean = real'(v.r0) * 2.0 ** (-real'(AcfFrac)) / (real'(ensemble) * real'(v.taps));
      int closed = int'(16.0 * $ln(mean) / $ln(2.0)) + 160;
      int error;
      if (closed < 1) closed = 1;
      if (closed > 1023) closed = 1023;
      error = power > closed ? power - closed : closed - power;
      power_count++;
      if (error > power_worst) power_worst = error;
      if (error > 1) fail($sformatf("power %0d, closed form %0d for R0 = %0d, E = %0d, T = %0d", power, closed,
                                    v.r0, ensemble, v.taps));
      magnitude = $sqrt(real'(v.re) * real'(v.re) + real'(v.im) * real'(v.im));
      if (real'(v.r0) >= magnitude) begin
        int closed_var = int'(255.0 * (1.0 - magnitude / real'(v.r0)));
        if (closed_var < 0) closed_var = 0;
        if (closed_var > 255) closed_var = 255;
        error = variance > closed_var ? variance - closed_var : closed_var - variance;
        variance_count++;
        if (error > variance_worst) variance_worst = error;
        if (error > 1)
          fail($sformatf("variance %0d, closed form %0d for R0 = %0d, R1 = (%0d, %0d)", variance, closed_var,
                         v.r0, v.re, v.im));
      end
    end
  endfunction

  // legal inputs: R0 at least |R1|, decided in exact arithmetic from a rounded estimate and Newton steps
  function automatic cfi_wide_t r0_above(cfi_wide_t re, cfi_wide_t im, int extra_bits);
    real magnitude = $sqrt(real'(re) * real'(re) + real'(im) * real'(im));
    cfi_wide_t limit = mask_of(SumW);
    square_t re_abs = square_t'(re < 0 ? -re : re);
    square_t im_abs = square_t'(im < 0 ? -im : im);
    square_t square = re_abs * re_abs + im_abs * im_abs;
    square_t root = square_t'(longint'($floor(magnitude / 2.0 ** 16))) << 16;
    cfi_wide_t r0;
    repeat (2) if (root != 0) root = (root + square / root) >> 1;
    while (root * root < square) root++;
    while (root > 0 && (root - 1) * (root - 1) >= square) root--;
    if (root < re_abs) root = re_abs;
    if (root < im_abs) root = im_abs;
    r0 = cfi_wide_t'(root);
    if (extra_bits > 0) r0 += random_wide() & mask_of(extra_bits);
    if (r0 > limit) r0 = limit;
    return r0;
  endfunction

  function automatic void add(cfi_wide_t r0, cfi_wide_t re, cfi_wide_t im, int taps);
    input_t v;
    v.r0 = r0;
    v.re = re;
    v.im = im;
    v.taps = taps;
    pending.push_back(v);
  endfunction

  function automatic void add_legal(cfi_wide_t re, cfi_wide_t im, int extra_bits);
    add(r0_above(re, im, extra_bits), re, im, 1 + $urandom_range(44));
  endfunction

  function automatic void place_octant(cfi_wide_t x, cfi_wide_t y, int octant, output cfi_wide_t re,
                                       output cfi_wide_t im);
    case (octant)
      0: begin re = x; im = y; end
      1: begin re = y; im = x; end
      2: begin re = -y; im = x; end
      3: begin re = -x; im = y; end
      4: begin re = -x; im = -y; end
      5: begin re = -y; im = -x; end
      6: begin re = y; im = -x; end
      default: begin re = x; im = -y; end
    endcase
  endfunction

  function automatic void build_sweep();
    int octant = 0;
    for (int x = 256; x < 512; x++) begin
      for (int y = 0; y <= x; y++) begin
        cfi_wide_t re, im;
        int shift = $urandom_range(SumW - 1 - 10);
        place_octant(cfi_wide_t'(x) <<< shift, cfi_wide_t'(y) <<< shift, octant, re, im);
        add_legal(re, im, $urandom_range(shift + 10));
        octant = (octant + 1) % 8;
      end
    end
  endfunction

  function automatic void build_edges();
    cfi_wide_t big = mask_of(SumW - 1);
    cfi_wide_t most_negative = -(cfi_wide_t'(1) <<< (SumW - 1));
    cfi_wide_t full = mask_of(SumW);
    cfi_wide_t values[$] = '{1, 2, 3, 255, 256, 65535, 65536, 1 << 30, cfi_wide_t'(1) <<< 62,
                             cfi_wide_t'(1) <<< 66, big >> 1, big};

    // all zero, and R0 alone
    add(0, 0, 0, 1);
    add(0, 0, 0, 45);
    for (int taps = 1; taps <= 45; taps++) add(1, 0, 0, taps);
    add(full, 0, 0, 1);
    add(full, 0, 0, 45);

    // axes and diagonals, the negative real axis, R0 equal to |R1|
    foreach (values[i]) begin
      cfi_wide_t v = values[i];
      add(v, v, 0, 1);
      add(v, -v, 0, 1);
      add(v, 0, v, 1);
      add(v, 0, -v, 1);
      add_legal(v, v, 0);
      add_legal(-v, v, 0);
      add_legal(-v, -v, 0);
      add_legal(v, -v, 0);
      add(full, -v, 0, 1 + $urandom_range(44));
    end
    add(full, most_negative, 0, 1);
    add(full, 0, most_negative, 1);
    add(full, most_negative, most_negative + 1, 1);

    // pythagorean magnitudes give R0 = |R1| exactly off the axes
    for (int k = 1; k < 40; k++) begin
      cfi_wide_t scale = cfi_wide_t'(1) <<< $urandom_range(SumW - 6);
      add(5 * scale, 3 * scale, 4 * scale, 1 + $urandom_range(44));
      add(13 * scale, -12 * scale, 5 * scale, 1 + $urandom_range(44));
      add(25 * scale, -7 * scale, -24 * scale, 1 + $urandom_range(44));
    end

    // smallest nonzero R1 with small and large R0
    add(1, 1, 0, 1);
    add(1, 0, 1, 1);
    add(1, -1, 0, 1);
    add(1, 0, -1, 1);
    add(full, 1, 0, 45);
    add(full, 0, -1, 45);
    add(full, -1, 0, 45);
    add(2, 1, -1, 2);
  endfunction

  // every 16-bit mantissa once as X and once as the mantissa of R0, so every interpolation input is reached
  function automatic void build_mantissas();
    for (int i = 0; i < (1 << 15); i++) begin
      cfi_wide_t x = cfi_wide_t'((1 << 15) + i);
      cfi_wide_t y = random_below_wide(x + 1);
      cfi_wide_t r = cfi_wide_t'((1 << 15) + (i * 7919) % (1 << 15));
      int shift = $urandom_range(SumW - 18);
      cfi_wide_t re, im;
      place_octant(x <<< shift, y <<< shift, i % 8, re, im);
      add(r <<< (shift + 2), re, im, 1 + $urandom_range(44));
    end
  endfunction

  // X = 65535 has a reciprocal of 2^16 + 1, so Y from 0 to X gives every ratio q but 32,768
  function automatic void build_ratios();
    for (int y = 0; y < (1 << 16); y++) begin
      int shift = $urandom_range(SumW - 18);
      cfi_wide_t re, im;
      place_octant(cfi_wide_t'(65535) <<< shift, cfi_wide_t'(y) <<< shift, y % 8, re, im);
      add_legal(re, im, $urandom_range(shift));
    end
  endfunction

  function automatic cfi_wide_t random_below_wide(cfi_wide_t limit);
    cfi_wide_t value = random_wide() & mask_of(126);
    return value % limit;
  endfunction

  function automatic void build_random(int count);
    for (int i = 0; i < count; i++) begin
      int width = 1 + $urandom_range(SumW - 2);
      cfi_wide_t mask = mask_of(width);
      cfi_wide_t re = random_wide() & mask;
      cfi_wide_t im = random_wide() & (($urandom_range(3) == 0) ? (mask >> $urandom_range(width)) : mask);
      if ($urandom_range(1)) re = -re;
      if ($urandom_range(1)) im = -im;
      if ($urandom_range(1)) begin
        cfi_wide_t t = re;
        re = im;
        im = t;
      end
      add_legal(re, im, $urandom_range(3) == 0 ? 0 : $urandom_range(width));
    end
  endfunction

  // driver: lines of LineGates beats, each with its own context and the odd token between lines
  task automatic drive_all();
    cfi_ctx_t ctx;
    int gate = 0;
    while (pending.size() != 0) begin
      cfi_sum_beat_t beat;
      expected_t e;
      input_t v = pending.pop_front();
      if (gate == 0) begin
        ctx = random_bits();
        ctx.cfg.ensemble = EnsW'(EnsMin + $urandom_range(EnsMax - EnsMin));
        if (full_rate) begin
          ready_percent = 100;
          gap_percent = 0;
        end else case ((line_count / 16) % 4)
          0: begin ready_percent = 100; gap_percent = 0; end
          1: begin ready_percent = 70; gap_percent = 10; end
          2: begin ready_percent = 100; gap_percent = 40; end
          default: begin ready_percent = 30; gap_percent = 20; end
        endcase
      end
      beat = random_bits();
      beat.mark = '0;
      beat.mark.first_gate = (gate == 0);
      beat.mark.last_gate = (gate == LineGates - 1 || pending.size() == 0);
      beat.line = LineW'(line_count);
      if (gate == 0) beat.ctx = ctx;
      beat.sum.r0 = SumW'(v.r0);
      beat.sum.r1_re = SumW'(v.re);
      beat.sum.r1_im = SumW'(v.im);
      beat.sum.taps = TapW'(v.taps);
      e.mark = beat.mark;
      e.line = beat.line;
      e.ctx = ctx;
      e.value = v;
      model.run(v.r0, v.re, v.im, v.taps, int'(ctx.cfg.ensemble), e.phase, e.power, e.variance);
      expected.push_back(e);
      drive_beat(beat);
      gate++;
      if (beat.mark.last_gate) begin
        gate = 0;
        line_count++;
        if ($urandom_range(7) == 0 || pending.size() == 0) begin
          ctx = random_bits();
          beat = random_bits();
          beat.mark = '0;
          beat.mark.token = 1'b1;
          beat.ctx = ctx;
          e.mark = beat.mark;
          e.line = beat.line;
          e.ctx = ctx;
          e.phase = 0;
          e.power = 0;
          e.variance = 0;
          expected.push_back(e);
          drive_beat(beat);
        end
      end
    end
    s_valid_i <= 1'b0;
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
          beats_out++;
          if (m_beat_o.mark !== e.mark || m_beat_o.line !== e.line || m_beat_o.ctx !== e.ctx)
            fail($sformatf("beat %0d: markers, line or context differ (mark %b, expected %b)", beats_out,
                           m_beat_o.mark, e.mark));
          if (int'(m_beat_o.est.phase) != e.phase || int'(m_beat_o.est.power) != e.power
              || int'(m_beat_o.est.variance) != e.variance)
            fail($sformatf("beat %0d: R0 %0d R1 (%0d, %0d) T %0d E %0d gave %0d/%0d/%0d, model %0d/%0d/%0d",
                           beats_out, e.value.r0, e.value.re, e.value.im, e.value.taps, e.ctx.cfg.ensemble,
                           m_beat_o.est.phase, m_beat_o.est.power, m_beat_o.est.variance, e.phase, e.power,
                           e.variance));
          if (!e.mark.token)
            check_closed_forms(e.value, int'(e.ctx.cfg.ensemble), int'(m_beat_o.est.phase),
                               int'(m_beat_o.est.power), int'(m_beat_o.est.variance));
        end
      end
      if (count_stalls && s_valid_i && !s_ready_o) stall_cycles++;
      m_ready_i <= ($urandom_range(99) < ready_percent);
      if (expected.size() == 0) last_progress = cycle;
      if (cycle - last_progress > WatchdogCycles) begin
        $error("watchdog: no output for %0d cycles, %0d beats expected", WatchdogCycles, expected.size());
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  initial begin
    s_valid_i = 1'b0;
    s_beat_i = '0;
    m_ready_i = 1'b0;
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    build_edges();
    build_sweep();
    build_mantissas();
    build_ratios();
    build_random(RandomInputs);
    $display("estimator: %0d inputs", pending.size());
    drive_all();

    ready_percent = 100;
    while (expected.size() != 0) @(posedge clk_i);
    repeat (30) @(posedge clk_i);

    // inputs with R0 below |R1| have defined codes too, so check them with the unit's input assertion off
    $assertoff(0, dut);
    for (int i = 0; i < 2000; i++) begin
      automatic int width = 1 + $urandom_range(SumW - 2);
      automatic cfi_wide_t re = random_wide() & mask_of(width);
      automatic cfi_wide_t im = random_wide() & mask_of(width);
      if ($urandom_range(1)) re = -re;
      if ($urandom_range(1)) im = -im;
      add(i % 4 == 0 ? 0 : random_wide() & mask_of(width), re, im, 1 + $urandom_range(44));
    end
    drive_all();
    while (expected.size() != 0) @(posedge clk_i);
    repeat (30) @(posedge clk_i);
    $asserton(0, dut);

    // one beat a cycle with the output always ready
    full_rate = 1'b1;
    build_random(2000);
    count_stalls = 1'b1;
    drive_all();
    count_stalls = 1'b0;
    $display("estimator: %0d stall cycles over 2,000 beats at full rate", stall_cycles);
    if (stall_cycles != 0) fail($sformatf("%0d input stall cycles at full rate", stall_cycles));
    while (expected.size() != 0) @(posedge clk_i);
    repeat (30) @(posedge clk_i);

    $display("arctangent: worst error %0d LSB over %0d inputs", atan_worst, atan_count);
    $display("power: worst error %0d code over %0d inputs", power_worst, power_count);
    $display("variance: worst error %0d code over %0d inputs", variance_worst, variance_count);
    $display("estimator: %0d beats checked, %0d cycles", beats_out, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
