`include "cfi_assert.svh"

module tb_filter;

  import cfi_ecf_pkg::*;

  localparam int Vectors = VectorsMax - 2;
  localparam int WatchdogCycles = 20000;
  localparam int PixelLatency = 17;
  localparam int OutputLatency = 2;
  localparam int ProjectionLatency = 6;
  localparam real VectorScale = 2.0 ** BasisFrac;

  typedef enum int {
    BasisOrthonormal,
    BasisRaw,
    BasisLarge,
    BasisUnit
  } basis_kind_e;

  typedef enum int {
    DataRandom,
    DataFullScale,
    DataExtreme,
    DataClutter,
    DataZero
  } data_kind_e;

  typedef struct {
    int frames;
    int pixels;
    int rank;
    int gain;
    basis_kind_e basis;
    data_kind_e data;
  } block_t;

  typedef struct {
    cfi_ecf_filt_beat_t beat;
    logic [31:0] tdata;
    logic [TuserOutW-1:0] tuser;
    logic tlast;
    bit saturated;
  } expected_t;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  logic s_valid_i;
  logic s_ready_o;
  cfi_ecf_filt_in_t s_beat_i;
  logic basis_write_i;
  logic basis_page_i;
  logic [BasisAddrW-1:0] basis_addr_i;
  logic [BasisRowW-1:0] basis_data_i;
  logic page_release_o;
  logic page_release_page_o;
  logic filt_valid;
  logic filt_ready;
  cfi_ecf_filt_beat_t filt_beat;
  logic m_axis_tvalid_o;
  logic m_axis_tready_i;
  logic [31:0] m_axis_tdata_o;
  logic [TuserOutW-1:0] m_axis_tuser_o;
  logic m_axis_tlast_o;
  logic block_done_o;
  logic saturated_o;

  cfi_ecf_filter u_filter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_valid_i          (s_valid_i),
      .s_ready_o          (s_ready_o),
      .s_beat_i           (s_beat_i),
      .basis_write_i      (basis_write_i),
      .basis_page_i       (basis_page_i),
      .basis_addr_i       (basis_addr_i),
      .basis_data_i       (basis_data_i),
      .page_release_o     (page_release_o),
      .page_release_page_o(page_release_page_o),
      .m_valid_o          (filt_valid),
      .m_ready_i          (filt_ready),
      .m_beat_o           (filt_beat)
  );

  cfi_ecf_output u_output (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (filt_valid),
      .s_ready_o      (filt_ready),
      .s_beat_i       (filt_beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .block_done_o   (block_done_o),
      .saturated_o    (saturated_o)
  );

  // No transfer offered or taken in reset, from the second edge in reset on, because a random start state
  // only meets its reset at the first clock edge.
  bit reset_edge_seen;

  always @(posedge clk_i) begin
    if (!rst_ni && reset_edge_seen
        && (s_ready_o === 1'b1 || m_axis_tvalid_o === 1'b1 || filt_valid === 1'b1)) begin
      $fatal(1, "ready or valid high in reset");
    end
    reset_edge_seen = !rst_ni;
  end

  int errors;
  int cycle;
  int last_progress;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // saturations of c and y met in the expected values
  int coef_saturations;
  int filt_saturations;

  // integer formulas of the filter and output chapters, S wider than 64 bits
  typedef logic signed [95:0] wide_t;

  function automatic longint saturate(longint value, int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint word_part(logic [BasisRowW-1:0] row, int j, int part);
    logic signed [BasisW-1:0] word = row[BasisWordW*j+BasisW*part+:BasisW];
    return longint'(word);
  endfunction

  function automatic void filter_pixel(int frames, int rank, logic [BasisRowW-1:0] rows[FramesMax],
                                       int xr[FramesMax], int xi[FramesMax],
                                       output longint yr[FramesMax], output longint yi[FramesMax]);
    longint cr[Vectors];
    longint ci[Vectors];
    for (int j = 0; j < Vectors; j++) begin
      longint pr = 0;
      longint pi = 0;
      for (int n = 0; n < frames; n++) begin
        pr += word_part(rows[n], j, 0) * xr[n] + word_part(rows[n], j, 1) * xi[n];
        pi += word_part(rows[n], j, 0) * xi[n] - word_part(rows[n], j, 1) * xr[n];
      end
      cr[j] = saturate((pr + 512) >>> 10, 36);
      ci[j] = saturate((pi + 512) >>> 10, 36);
      if (j < rank && (cr[j] != (pr + 512) >>> 10 || ci[j] != (pi + 512) >>> 10))
        coef_saturations++;
    end
    for (int n = 0; n < FramesMax; n++) begin
      wide_t  sr = (wide_t'(xr[n]) <<< 42) + (wide_t'(1) <<< 29);
      wide_t  si = (wide_t'(xi[n]) <<< 42) + (wide_t'(1) <<< 29);
      longint floor_r;
      longint floor_i;
      for (int j = 0; j < rank; j++) begin
        wide_t vr = wide_t'(word_part(rows[n], j, 0));
        wide_t vi = wide_t'(word_part(rows[n], j, 1));
        sr -= vr * wide_t'(cr[j]) - vi * wide_t'(ci[j]);
        si -= vr * wide_t'(ci[j]) + vi * wide_t'(cr[j]);
      end
      floor_r = longint'(sr >>> 30);
      floor_i = longint'(si >>> 30);
      yr[n]   = saturate(floor_r, 32);
      yi[n]   = saturate(floor_i, 32);
      if (n < frames && (yr[n] != floor_r || yi[n] != floor_i)) filt_saturations++;
    end
  endfunction

  function automatic logic [15:0] output_part(longint y, int gain, ref bit saturated);
    longint value = ((y <<< gain) + 2048) >>> 12;
    if (value > 32767 || value < -32768) saturated = 1'b1;
    return 16'(saturate(value, 16));
  endfunction

  // basis words
  function automatic real gaussian();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom_range(65535)) / 65536.0;
    return sum - 6.0;
  endfunction

  function automatic int random_word();
    case ($urandom_range(
        3
    ))
      0: return (1 << (BasisW - 1)) - 1;
      1: return -(1 << (BasisW - 1));
      default: return int'($urandom_range((1 << BasisW) - 1)) - (1 << (BasisW - 1));
    endcase
  endfunction

  function automatic void make_basis(block_t b, output logic [BasisRowW-1:0] rows[FramesMax]);
    real vr[VectorsMax][FramesMax];
    real vi[VectorsMax][FramesMax];
    int order[$];
    int phase[VectorsMax];
    for (int j = 0; j < VectorsMax; j++) begin
      for (int n = 0; n < FramesMax; n++) begin
        vr[j][n] = gaussian();
        vi[j][n] = gaussian();
      end
    end
    // complex Gram-Schmidt, two passes
    for (int j = 0; j < VectorsMax; j++) begin
      real norm = 0.0;
      for (int pass = 0; pass < 2; pass++) begin
        for (int l = 0; l < j; l++) begin
          real dr = 0.0;
          real di = 0.0;
          for (int n = 0; n < b.frames; n++) begin
            dr += vr[l][n] * vr[j][n] + vi[l][n] * vi[j][n];
            di += vr[l][n] * vi[j][n] - vi[l][n] * vr[j][n];
          end
          for (int n = 0; n < b.frames; n++) begin
            vr[j][n] -= dr * vr[l][n] - di * vi[l][n];
            vi[j][n] -= dr * vi[l][n] + di * vr[l][n];
          end
        end
      end
      for (int n = 0; n < b.frames; n++) norm += vr[j][n] * vr[j][n] + vi[j][n] * vi[j][n];
      norm = $sqrt(norm);
      for (int n = 0; n < b.frames; n++) begin
        vr[j][n] /= norm;
        vi[j][n] /= norm;
      end
    end
    // unit vectors with a phase of a quarter turn are exactly orthonormal in s1.26
    for (int n = 0; n < b.frames; n++) order.push_back(n);
    order.shuffle();
    for (int j = 0; j < VectorsMax; j++) phase[j] = $urandom_range(3);
    for (int n = 0; n < FramesMax; n++) begin
      for (int j = 0; j < VectorsMax; j++) begin
        int wr;
        int wi;
        if (b.basis == BasisUnit && j < b.rank) begin
          int hit = (order[j] == n) ? 1 << BasisFrac : 0;
          wr = (phase[j] == 0) ? hit : (phase[j] == 2) ? -hit : 0;
          wi = (phase[j] == 1) ? hit : (phase[j] == 3) ? -hit : 0;
        end else if (b.basis == BasisRaw || j >= b.rank || n >= b.frames) begin
          // words the filter must not use, or words far from an orthonormal basis
          wr = random_word();
          wi = random_word();
        end else begin
          real scale = (b.basis == BasisLarge) ? 1.98 * VectorScale / $sqrt(2.0) : VectorScale;
          wr = int'(saturate(longint'(vr[j][n] * scale), BasisW));
          wi = int'(saturate(longint'(vi[j][n] * scale), BasisW));
        end
        rows[n][BasisWordW*j+:BasisWordW] = {wi[BasisW-1:0], wr[BasisW-1:0]};
      end
    end
  endfunction

  // samples
  function automatic void make_pixel(block_t b, logic [BasisRowW-1:0] rows[FramesMax],
                                     output int xr[FramesMax], output int xi[FramesMax]);
    int scale = 1 << $urandom_range(15, 1);
    int pattern = $urandom_range(3);
    real ar[Vectors];
    real ai[Vectors];
    for (int j = 0; j < Vectors; j++) begin
      ar[j] = gaussian() * 9000.0 / $sqrt(real'(b.rank) + 1.0);
      ai[j] = gaussian() * 9000.0 / $sqrt(real'(b.rank) + 1.0);
    end
    for (int n = 0; n < FramesMax; n++) begin
      xr[n] = 0;
      xi[n] = 0;
      if (n >= b.frames) continue;
      case (b.data)
        DataRandom: begin
          xr[n] = int'($urandom_range(2 * scale - 1)) - scale;
          xi[n] = int'($urandom_range(2 * scale - 1)) - scale;
        end
        DataFullScale: begin
          xr[n] = int'($urandom_range(65535)) - 32768;
          xi[n] = int'($urandom_range(65535)) - 32768;
        end
        DataExtreme: begin
          case (pattern)
            0: begin
              xr[n] = -32768;
              xi[n] = -32768;
            end
            1: begin
              xr[n] = 32767;
              xi[n] = -32768;
            end
            2: begin
              xr[n] = (n % 2) ? 32767 : -32768;
              xi[n] = (n % 2) ? -32768 : 32767;
            end
            default: begin
              xr[n] = (n % 3) ? -32768 : 32767;
              xi[n] = -32768;
            end
          endcase
        end
        DataClutter: begin
          // clutter in the span of the applied vectors plus a little noise
          real sr = gaussian() * 4.0;
          real si = gaussian() * 4.0;
          for (int j = 0; j < b.rank; j++) begin
            real wr = real'(word_part(rows[n], j, 0)) / VectorScale;
            real wi = real'(word_part(rows[n], j, 1)) / VectorScale;
            sr += wr * ar[j] - wi * ai[j];
            si += wr * ai[j] + wi * ar[j];
          end
          xr[n] = int'(saturate(longint'(sr), 16));
          xi[n] = int'(saturate(longint'(si), 16));
        end
        default: begin
        end
      endcase
    end
  endfunction

  // plan and expected beats
  block_t plan[$];
  // rows and samples kept flat, 32 to a block or pixel
  logic [BasisRowW-1:0] plan_rows[$];
  int plan_xr[$];
  int plan_xi[$];
  expected_t expected_filter[$];
  expected_t expected_axis[$];
  int expected_saturated;
  int expected_blocks;

  function automatic void add_block(block_t b);
    logic [BasisRowW-1:0] rows[FramesMax];
    make_basis(b, rows);
    plan.push_back(b);
    for (int n = 0; n < FramesMax; n++) plan_rows.push_back(rows[n]);
    for (int p = 0; p < b.pixels; p++) begin
      int xr[FramesMax];
      int xi[FramesMax];
      longint yr[FramesMax];
      longint yi[FramesMax];
      make_pixel(b, rows, xr, xi);
      for (int n = 0; n < FramesMax; n++) begin
        plan_xr.push_back(xr[n]);
        plan_xi.push_back(xi[n]);
      end
      filter_pixel(b.frames, b.rank, rows, xr, xi, yr, yi);
      for (int n = 0; n < b.frames; n++) begin
        expected_t e;
        bit saturated = 1'b0;
        e.beat.gain = GainW'(b.gain);
        e.beat.rank = RankW'(b.rank);
        e.beat.mark.block_first = (p == 0 && n == 0);
        e.beat.mark.block_last = (p == b.pixels - 1 && n == b.frames - 1);
        e.beat.mark.pixel_first = (n == 0);
        e.beat.mark.pixel_last = (n == b.frames - 1);
        e.beat.y.i = FiltW'(yr[n]);
        e.beat.y.q = FiltW'(yi[n]);
        e.tdata = {output_part(yi[n], b.gain, saturated), output_part(yr[n], b.gain, saturated)};
        e.tuser = '0;
        e.tuser[TuserPixelBit] = (n == 0);
        e.tuser[TuserFirstBit] = (p == 0 && n == 0);
        e.tuser[TuserRankLsb+:RankW] = RankW'(b.rank);
        e.tlast = e.beat.mark.block_last;
        e.saturated = saturated;
        expected_filter.push_back(e);
        expected_axis.push_back(e);
        if (saturated) expected_saturated++;
      end
    end
    expected_blocks++;
  endfunction

  function automatic block_t random_block(int frames);
    block_t b;
    b.frames = frames;
    b.pixels = 1 + $urandom_range(5);
    b.rank   = $urandom_range(Vectors);
    b.gain   = ($urandom_range(3) == 0) ? $urandom_range(15) : $urandom_range(4);
    case ($urandom_range(
        7
    ))
      0: b.basis = BasisRaw;
      1: b.basis = BasisLarge;
      2, 3: b.basis = BasisUnit;
      default: b.basis = BasisOrthonormal;
    endcase
    b.data = data_kind_e'($urandom_range(4));
    return b;
  endfunction

  // solver side: pages in publication order, a page written only while free
  int published;
  int released;
  int blocks_written;
  bit page_free[Pages];
  int write_gap_percent;

  always @(posedge clk_i) begin
    if (rst_ni && page_release_o) begin
      if (released >= blocks_written) begin
        fail("page release with no block in flight");
      end else if (int'(page_release_page_o) != released % 2) begin
        fail($sformatf("release of page %0d, expected page %0d", page_release_page_o, released % 2
             ));
      end
      page_free[page_release_page_o] <= 1'b1;
      released <= released + 1;
    end
  end

  task automatic solver();
    @(negedge clk_i);
    for (int b = 0; b < plan.size(); b++) begin
      int page = b % 2;
      // a page may be written in the cycle of its release, the write then lands after the last read
      while (!page_free[page] && !(page_release_o && page_release_page_o == page[0]))
      @(negedge clk_i);
      for (int n = 0; n < plan[b].frames; n++) begin
        while ($urandom_range(
            99
        ) < write_gap_percent) begin
          basis_write_i = 1'b0;
          for (int word = 0; word < BasisRowW / 32; word++) basis_data_i[32*word+:32] = $urandom();
          @(negedge clk_i);
        end
        basis_write_i = 1'b1;
        basis_page_i  = page[0];
        basis_addr_i  = BasisAddrW'(n);
        basis_data_i  = plan_rows[b*FramesMax+n];
        @(negedge clk_i);
        basis_write_i = 1'b0;
      end
      page_free[page] = 1'b0;
      blocks_written++;
      published++;
    end
  endtask

  // block store side
  int gap_percent;
  int pixel_base;

  task automatic driver();
    int pixel = 0;
    @(negedge clk_i);
    for (int b = 0; b < plan.size(); b++) begin
      while (published <= b) begin
        s_valid_i = 1'b0;
        @(negedge clk_i);
      end
      for (int p = 0; p < plan[b].pixels; p++) begin
        for (int n = 0; n < plan[b].frames; n++) begin
          cfi_ecf_filt_in_t beat;
          while (gap_percent > 0 && $urandom_range(
              99
          ) < gap_percent) begin
            s_valid_i = 1'b0;
            s_beat_i  = {$urandom(), $urandom(), $urandom(), $urandom()};
            @(negedge clk_i);
          end
          // the block parameters count only on the block's first beat
          beat = {$urandom(), $urandom(), $urandom(), $urandom()};
          beat.beat.mark.block_first = (p == 0 && n == 0);
          beat.beat.mark.block_last = (p == plan[b].pixels - 1 && n == plan[b].frames - 1);
          beat.beat.mark.pixel_first = (n == 0);
          beat.beat.mark.pixel_last = (n == plan[b].frames - 1);
          beat.beat.iq.i = SampleW'(plan_xr[pixel*FramesMax+n]);
          beat.beat.iq.q = SampleW'(plan_xi[pixel*FramesMax+n]);
          if (p == 0 && n == 0) begin
            beat.beat.cfg.frames = FramesW'(plan[b].frames);
            beat.beat.cfg.gain = GainW'(plan[b].gain);
            beat.basis.rank = RankW'(plan[b].rank);
            beat.basis.page = 1'(b % 2);
          end
          s_valid_i = 1'b1;
          s_beat_i  = beat;
          @(posedge clk_i);
          while (!s_ready_o) @(posedge clk_i);
          @(negedge clk_i);
        end
        pixel++;
      end
    end
    s_valid_i = 1'b0;
  endtask

  // output side
  int ready_percent = 100;

  always @(negedge clk_i) begin
    m_axis_tready_i <= ($urandom_range(99) < ready_percent);
  end

  int filter_checked;
  int axis_checked;
  int saturated_seen;
  int blocks_done_seen;
  bit last_taken_q;

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      if (filt_valid && filt_ready) begin
        last_progress = cycle;
        if (expected_filter.size() == 0) begin
          fail("filter beat with nothing expected");
        end else begin
          automatic expected_t e = expected_filter.pop_front();
          if (filt_beat !== e.beat) begin
            fail($sformatf(
                 "filter beat %0d: y %0d %0d mark %b gain %0d rank %0d, expected y %0d %0d mark %b gain %0d rank %0d",
                 filter_checked,
                 $signed(
                     filt_beat.y.i
                 ),
                 $signed(
                     filt_beat.y.q
                 ),
                 filt_beat.mark,
                 filt_beat.gain,
                 filt_beat.rank,
                 $signed(
                     e.beat.y.i
                 ),
                 $signed(
                     e.beat.y.q
                 ),
                 e.beat.mark,
                 e.beat.gain,
                 e.beat.rank
                 ));
          end
          filter_checked++;
        end
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        if (expected_axis.size() == 0) begin
          fail("output beat with nothing expected");
        end else begin
          automatic expected_t e = expected_axis.pop_front();
          if (m_axis_tdata_o !== e.tdata || m_axis_tuser_o !== e.tuser || m_axis_tlast_o !== e.tlast) begin
            fail($sformatf(
                 "output beat %0d: tdata %h tuser %b tlast %b, expected %h %b %b",
                 axis_checked,
                 m_axis_tdata_o,
                 m_axis_tuser_o,
                 m_axis_tlast_o,
                 e.tdata,
                 e.tuser,
                 e.tlast
                 ));
          end
          axis_checked++;
        end
      end
      if (saturated_o) saturated_seen++;
      if (block_done_o) begin
        blocks_done_seen++;
        if (!last_taken_q) fail("block done without a last beat taken on the edge before");
      end
      if (!block_done_o && last_taken_q) fail("last beat taken without block done");
      last_taken_q <= m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;
    end else begin
      last_taken_q <= 1'b0;
    end
  end

  // closest approach to the orthogonality bound of the filter chapter, from the filter's own check
  real worst_orthogonality;
  real worst_rounding;

  always @(posedge clk_i) begin
    if (rst_ni && u_filter.u_check.checked) begin
      if (u_filter.u_check.ratio > worst_orthogonality)
        worst_orthogonality = u_filter.u_check.ratio;
      if (u_filter.u_check.rounding_ratio > worst_rounding)
        worst_rounding = u_filter.u_check.rounding_ratio;
    end
  end

  // input stalls while a segment streams without gaps
  bit count_stalls;
  int stall_cycles;
  int stall_run;
  int worst_stall_run;

  always @(posedge clk_i) begin
    if (count_stalls && s_valid_i && !s_ready_o) begin
      stall_cycles++;
      stall_run++;
      if (stall_run > worst_stall_run) worst_stall_run = stall_run;
    end else begin
      stall_run = 0;
    end
  end

  task automatic run_plan(string name);
    int first_sample = axis_checked;
    last_progress = cycle;
    fork
      solver();
      driver();
    join
    while (expected_axis.size() != 0) begin
      @(posedge clk_i);
      if (cycle - last_progress > WatchdogCycles) begin
        fail($sformatf("%s: no progress, %0d beats outstanding", name, expected_axis.size()));
        break;
      end
    end
    repeat (4) @(posedge clk_i);
    if (released != expected_blocks)
      fail($sformatf("%s: %0d page releases for %0d blocks", name, released, expected_blocks));
    if (blocks_done_seen != expected_blocks)
      fail($sformatf(
           "%s: %0d block done pulses for %0d blocks", name, blocks_done_seen, expected_blocks));
    if (saturated_seen != expected_saturated)
      fail($sformatf(
           "%s: %0d saturation pulses for %0d saturated samples",
           name,
           saturated_seen,
           expected_saturated
           ));
    $display("%s: %0d blocks, %0d samples checked, %0d saturated", name, expected_blocks,
             axis_checked - first_sample, saturated_seen);
    plan.delete();
    plan_rows.delete();
    plan_xr.delete();
    plan_xi.delete();
    published = 0;
    blocks_written = 0;
    released = 0;
    expected_blocks = 0;
    blocks_done_seen = 0;
    saturated_seen = 0;
    expected_saturated = 0;
  endtask

  task automatic reset_dut();
    rst_ni = 1'b0;
    s_valid_i = 1'b0;
    basis_write_i = 1'b0;
    page_free[0] = 1'b1;
    page_free[1] = 1'b1;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
  endtask

  // latency of one pixel through an idle filter and output stage
  int latency_accept_cycle;
  int latency_filter_cycle;
  int latency_axis_cycle;

  task automatic measure_latency();
    block_t b;
    b.frames = 8;
    b.pixels = 1;
    b.rank   = 3;
    b.gain   = 0;
    b.basis  = BasisOrthonormal;
    b.data   = DataRandom;
    add_block(b);
    latency_accept_cycle = -1;
    latency_filter_cycle = -1;
    latency_axis_cycle   = -1;
    fork
      run_plan("latency");
      begin
        // values read on an edge are those before it: a handshake seen is taken on this edge, and a valid
        // seen for the first time rose on the edge before
        while (latency_axis_cycle < 0) begin
          @(posedge clk_i);
          if (s_valid_i && s_ready_o && s_beat_i.beat.mark.pixel_last)
            latency_accept_cycle = int'($time / 2);
          if (filt_valid && latency_filter_cycle < 0) latency_filter_cycle = int'($time / 2) - 1;
          if (m_axis_tvalid_o && latency_axis_cycle < 0) latency_axis_cycle = int'($time / 2) - 1;
        end
      end
    join
    $display(
        "latency: first filtered sample %0d cycles, first output beat %0d cycles after the pixel's last input",
        latency_filter_cycle - latency_accept_cycle, latency_axis_cycle - latency_accept_cycle);
    if (latency_filter_cycle - latency_accept_cycle != PixelLatency)
      fail($sformatf(
           "filter latency %0d, expected %0d",
           latency_filter_cycle - latency_accept_cycle,
           PixelLatency
           ));
    if (latency_axis_cycle - latency_filter_cycle != OutputLatency)
      fail($sformatf(
           "output latency %0d, expected %0d",
           latency_axis_cycle - latency_filter_cycle,
           OutputLatency
           ));
  endtask

  // a fixed N streamed without gaps must never stall
  task automatic measure_throughput(int frames);
    for (int i = 0; i < 4; i++) begin
      block_t b = random_block(frames);
      b.pixels = 16;
      add_block(b);
    end
    gap_percent = 0;
    ready_percent = 100;
    write_gap_percent = 0;
    stall_cycles = 0;
    count_stalls = 1'b1;
    run_plan($sformatf("throughput N=%0d", frames));
    count_stalls = 1'b0;
    if (stall_cycles != 0)
      fail($sformatf("%0d input stall cycles at fixed N = %0d", stall_cycles, frames));
  endtask

  // one stall when N falls, within the bound of the filter chapter
  task automatic measure_frames_change(int from, int to);
    int bound = from + ProjectionLatency - 3 * to;
    for (int i = 0; i < 3; i++) begin
      block_t b = random_block(i == 0 ? from : to);
      b.pixels = (i == 0) ? 6 : 16;
      add_block(b);
    end
    gap_percent = 0;
    ready_percent = 100;
    write_gap_percent = 0;
    stall_cycles = 0;
    worst_stall_run = 0;
    count_stalls = 1'b1;
    run_plan($sformatf("N %0d to %0d", from, to));
    count_stalls = 1'b0;
    $display("N %0d to %0d: %0d stall cycles, longest %0d, bound %0d", from, to, stall_cycles,
             worst_stall_run, bound < 0 ? 0 : bound);
    if (stall_cycles > (bound < 0 ? 0 : bound))
      fail($sformatf("N %0d to %0d stalls %0d cycles, bound %0d", from, to, stall_cycles, bound));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    s_beat_i = '0;
    basis_page_i = 1'b0;
    basis_addr_i = '0;
    basis_data_i = '0;
    gap_percent = 0;
    write_gap_percent = 0;
    reset_dut();

    if (!$test$plusargs("skip_start")) measure_latency();

    // every N, every rank, random gaps and backpressure
    gap_percent = 20;
    ready_percent = 70;
    write_gap_percent = 30;
    if (!$test$plusargs("skip_start")) begin
      for (int frames = FramesMin; frames <= FramesMax; frames++) begin
        automatic block_t b = random_block(frames);
        b.rank = frames % (Vectors + 1);
        add_block(b);
      end
      run_plan("every N");
    end

    measure_throughput(FramesMin);
    measure_throughput(FramesMax);
    measure_throughput(16);
    measure_frames_change(32, 8);
    measure_frames_change(32, 16);
    measure_frames_change(12, 8);
    measure_frames_change(8, 32);

    // saturation of c and y, heavy output backpressure
    gap_percent = 5;
    ready_percent = 30;
    write_gap_percent = 50;
    for (int i = 0; i < 12; i++) begin
      automatic
      block_t
      b = random_block(
          (i % 2) ? FramesMax : FramesMin + $urandom_range(FramesMax - FramesMin)
      );
      b.basis = (i % 3 == 0) ? BasisRaw : BasisLarge;
      b.data  = (i % 2) ? DataExtreme : DataFullScale;
      b.gain  = 15 - i;
      b.rank  = Vectors - (i % 3);
      add_block(b);
    end
    run_plan("saturation");

    // random blocks, random ready
    for (int round = 0; round < 6; round++) begin
      gap_percent = $urandom_range(40);
      ready_percent = 20 + $urandom_range(80);
      write_gap_percent = $urandom_range(60);
      for (int i = 0; i < 8; i++) begin
        automatic
        int
        frames = ($urandom_range(
            3
        ) == 0) ? (($urandom_range(
            1
        ) == 0) ? FramesMin : FramesMax) : FramesMin + $urandom_range(
            FramesMax - FramesMin
        );
        add_block(random_block(frames));
      end
      run_plan($sformatf("random round %0d", round));
    end

    // reset in mid-traffic, then a clean run
    gap_percent   = 10;
    ready_percent = 60;
    for (int i = 0; i < 4; i++)
    add_block(random_block(FramesMin + $urandom_range(FramesMax - FramesMin)));
    fork
      begin
        fork
          run_plan("interrupted");
        join_none
        repeat (150 + $urandom_range(100)) @(posedge clk_i);
        @(negedge clk_i);
        rst_ni = 1'b0;
        disable fork;
      end
    join
    expected_filter.delete();
    expected_axis.delete();
    plan.delete();
    plan_rows.delete();
    plan_xr.delete();
    plan_xi.delete();
    published = 0;
    blocks_written = 0;
    released = 0;
    expected_blocks = 0;
    blocks_done_seen = 0;
    saturated_seen = 0;
    expected_saturated = 0;
    reset_dut();
    for (int i = 0; i < 6; i++)
    add_block(random_block(FramesMin + $urandom_range(FramesMax - FramesMin)));
    run_plan("after reset");

    $display("orthogonality: worst measure over bound %g, worst share of the rounding terms %g",
             worst_orthogonality, worst_rounding);
    $display("saturations in the expected values: %0d of c, %0d of y", coef_saturations,
             filt_saturations);
    if (coef_saturations == 0 || filt_saturations == 0) fail("c or y never saturated");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
