module tb_das_lane;

  import cfi_das_pkg::*;

  localparam int LanesTested = 2;
  localparam int LaneUnderTest[LanesTested] = '{0, 31};
  localparam int WatchdogCycles = 400000;
  localparam longint TauUnit = 65536;
  localparam real TauBound = 1.0 / 65536.0;
  localparam real CordicGain = 1.6467602581210654;

  typedef cfi_das_pos_t [Pages-1:0][Slots-1:0] lane_positions_t;
  typedef logic [Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  cfi_das_issue_t issue;
  cfi_das_write_t write;
  lane_positions_t positions[LanesTested];
  window_t window;
  cfi_das_lane_out_t lane_out[LanesTested];

  int errors;
  int print_limit = 40;
  longint edge_count;

  function automatic void fail(string message);
    errors++;
    if (errors <= print_limit) $error("cycle %0d: %s", edge_count, message);
    else if (errors == print_limit + 1) $display("further errors are counted but not printed");
  endfunction

  // read position probe of each lane, in issue order
  longint tau_expected[LanesTested][$];
  real tau_double_expected[LanesTested][$];
  real worst_tau_error = 0.0;
  longint tau_checked;

  for (genvar k = 0; k < LanesTested; k++) begin : gen_lane
    cfi_das_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_i     (LaneIdxW'(LaneUnderTest[k])),
        .issue_i    (issue),
        .write_i    (write),
        .positions_i(positions[k]),
        .window_i   (window),
        .out_o      (lane_out[k])
    );

    always @(negedge clk_i) begin
      if (rst_ni && u_lane.u_delay.tau_valid_o === 1'b1) begin
        longint seen;
        real seen_samples;
        real error_samples;
        seen = longint'($signed(u_lane.u_delay.tau_o));
        if (tau_expected[k].size() == 0) begin
          fail($sformatf("lane %0d: read position %0d shown with no issue in flight", LaneUnderTest[k], seen));
        end else begin
          longint exact;
          real reference;
          exact = tau_expected[k].pop_front();
          reference = tau_double_expected[k].pop_front();
          seen_samples = real'(seen) / real'(TauUnit);
          error_samples = seen_samples > reference ? seen_samples - reference : reference - seen_samples;
          if (error_samples > worst_tau_error) worst_tau_error = error_samples;
          tau_checked++;
          if (error_samples > TauBound)
            fail($sformatf("lane %0d: read position %.9f samples, double-precision %.9f, error %.3e above 2^-16",
                           LaneUnderTest[k], seen_samples, reference, error_samples));
          if (seen != exact)
            fail($sformatf("lane %0d: read position %0d, the chapter's T + R gives %0d", LaneUnderTest[k], seen,
                           exact));
        end
      end
    end
  end

  // geometry of a page as the bench generated it
  typedef enum int {
    GeoFlat,
    GeoFlatSteered,
    GeoPhased,
    GeoConvex,
    GeoFarOff,
    GeoCorner,
    GeoRandom
  } geometry_e;

  typedef enum int {
    WinRect,
    WinHann,
    WinHamming,
    WinTukey,
    WinRandom,
    WinMax
  } window_e;

  typedef struct {
    geometry_e kind;
    real pitch;
    real radius;
    real span;
  } page_geometry_t;

  page_geometry_t page_geometry[Pages];
  window_e page_window[Pages];

  // record mirror of each tested lane, by half, slot and sample
  int record_i[LanesTested][2][Slots][SamplesMax];
  int record_q[LanesTested][2][Slots][SamplesMax];
  bit record_written[LanesTested][2][Slots][SamplesMax];
  int record_samples[2];

  // expected contribution of one channel
  typedef struct {
    bit zero;
    string reason;
    longint tau;
    real tau_double;
    longint distance;
    longint width;
    longint offset;
    longint weight;
    longint v_i;
    longint v_q;
    longint x_rot;
    longint y_rot;
    longint out_re;
    longint out_im;
    longint samples;
  } contribution_t;

  // an issue on its way: read on edge read_edge, output due on edge due_edge
  typedef struct {
    cfi_das_issue_t issue;
    lane_positions_t positions[LanesTested];
    window_t window;
    longint read_edge;
    longint due_edge;
    string label;
  } flight_t;

  typedef struct {
    longint due_edge;
    contribution_t value[LanesTested];
    string label;
  } expectation_t;

  typedef struct {
    cfi_das_write_t write;
    longint ram_edge;
  } write_flight_t;

  typedef struct {
    bit valid;
    cfi_das_issue_t issue;
    string label;
  } issue_slot_t;

  issue_slot_t issue_queue[$];
  cfi_das_write_t write_queue[$];
  flight_t flights[$];
  write_flight_t write_flights[$];
  expectation_t expectations[$];

  int category[string];
  real worst_cordic_error = 0.0;
  real worst_bench_tau_error = 0.0;
  longint outputs_checked;
  longint nonzero_checked;
  longint idle_outputs_checked;

  // fixed-point helpers
  function automatic longint coord(real samples);
    longint value;
    real scaled;
    scaled = samples * real'(TauUnit);
    value = scaled >= 0.0 ? longint'(scaled + 0.5) : -longint'(-scaled + 0.5);
    if (value > (longint'(1) <<< 27) - 1) value = (longint'(1) <<< 27) - 1;
    if (value < -(longint'(1) <<< 27)) value = -(longint'(1) <<< 27);
    return value;
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom()) / 4294967295.0;
  endfunction

  function automatic longint isqrt_nearest(longint q);
    longint root;
    root = longint'($floor($sqrt(real'(q))));
    while (root > 0 && root * root > q) root--;
    while ((root + 1) * (root + 1) <= q) root++;
    if (q - root * root > root) root++;
    return root;
  endfunction

  function automatic longint root_of(cfi_das_issue_t value, cfi_das_pos_t position);
    longint dx;
    longint dz;
    dx = longint'(value.x) - longint'(position.x);
    dz = longint'(value.z) - longint'(position.z);
    return isqrt_nearest(dx * dx + dz * dz);
  endfunction

  function automatic int leading_one(longint value);
    int position;
    position = -1;
    for (int bit_index = 0; bit_index < 40; bit_index++) if (value[bit_index]) position = bit_index;
    return position;
  endfunction

  // half-width and its reciprocal for one focal point
  function automatic void half_width(longint alpha, longint range, longint minimum, output longint width,
                                     output longint gm, output int shift);
    longint product;
    longint normalized;
    product = (alpha * range) >>> 14;
    width = product > minimum ? product : minimum;
    if (width > (longint'(1) <<< 27) - 1) width = (longint'(1) <<< 27) - 1;
    shift = leading_one(width);
    normalized = width <<< (26 - shift);
    gm = (longint'(1) <<< 46) / normalized;
  endfunction

  // the chapter's Arithmetic section, in exact integers
  function automatic contribution_t contribution(int k, cfi_das_issue_t value, lane_positions_t lane_positions,
                                                 window_t lane_window);
    contribution_t result;
    cfi_das_pos_t position;
    int slot;
    int page;
    int half;
    int channel;
    longint dx;
    longint dz;
    longint root;
    longint n0;
    longint fraction;
    longint product;
    longint phase;
    longint quadrant;
    longint angle;
    longint x;
    longint y;
    longint distance;
    longint entry;
    longint low;
    longint high;
    longint samples;
    int part_i[2];
    int part_q[2];
    slot = value.tag.slot;
    page = value.tag.page;
    half = value.half;
    channel = LaneUnderTest[k] + Lanes * slot;
    position = lane_positions[page][slot];
    samples = longint'(value.samples);

    // read position
    dx = longint'(value.x) - longint'(position.x);
    dz = longint'(value.z) - longint'(position.z);
    root = isqrt_nearest(dx * dx + dz * dz);
    result.tau = longint'(value.t) + root;
    result.tau_double = real'(value.t) / real'(TauUnit) +
        $sqrt((real'(dx) / real'(TauUnit)) ** 2 + (real'(dz) / real'(TauUnit)) ** 2);
    n0 = result.tau >>> 16;
    fraction = result.tau & (TauUnit - 1);
    result.samples = samples;
    begin
      real deviation;
      deviation = real'(result.tau) / real'(TauUnit) - result.tau_double;
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > worst_bench_tau_error) worst_bench_tau_error = deviation;
      if (deviation > TauBound / 2.0 + 1.0e-12)
        fail($sformatf("bench: T + R = %0d is %.3e samples from the double-precision delay", result.tau, deviation));
    end

    // aperture
    distance = longint'(position.s) - longint'(value.a);
    if (distance < 0) distance = -distance;
    result.distance = distance;
    result.width = longint'(value.half_width);
    result.offset = (distance * longint'(value.recip)) >>> (int'(value.recip_shift) + 4);

    result.zero = 1'b1;
    result.out_re = 0;
    result.out_im = 0;
    if (!value.mask[channel]) begin
      result.reason = "masked";
      return result;
    end
    if (distance >= result.width) begin
      result.reason = "aperture";
      return result;
    end
    if (result.offset >= 65536)
      fail($sformatf("bench: D = %0d below H = %0d gives U = %0d", distance, result.width, result.offset));
    if (result.tau < 0) begin
      result.reason = "before_record";
      return result;
    end
    if (n0 > samples - 2) begin
      result.reason = "past_record";
      return result;
    end
    result.zero = 1'b0;
    result.reason = "inside";

    // interpolation
    for (int step = 0; step < 2; step++) begin
      if (!record_written[k][half][slot][n0+step]) begin
        fail($sformatf("bench: lane %0d reads sample %0d of half %0d slot %0d, never written", LaneUnderTest[k],
                       n0 + step, half, slot));
      end
      part_i[step] = record_i[k][half][slot][n0+step];
      part_q[step] = record_q[k][half][slot][n0+step];
    end
    result.v_i = (longint'(part_i[0]) * 65536 + longint'(part_i[1] - part_i[0]) * fraction + 512) >>> 10;
    result.v_q = (longint'(part_q[0]) * 65536 + longint'(part_q[1] - part_q[0]) * fraction + 512) >>> 10;

    // phase and rotation
    product = result.tau * longint'(value.rho);
    phase = ((product >>> 24) - longint'(value.psi)) & ((longint'(1) <<< PhaseW) - 1);
    quadrant = phase >>> 18;
    angle = 16 * (phase & ((longint'(1) <<< 18) - 1));
    case (quadrant)
      0: begin
        x = 4 * result.v_i;
        y = 4 * result.v_q;
      end
      1: begin
        x = -4 * result.v_q;
        y = 4 * result.v_i;
      end
      2: begin
        x = -4 * result.v_i;
        y = -4 * result.v_q;
      end
      default: begin
        x = 4 * result.v_q;
        y = -4 * result.v_i;
      end
    endcase
    for (int i = 0; i < CordicIters; i++) begin
      longint x_next;
      longint y_next;
      if (angle >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        angle -= longint'(CordicAngle[i]);
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        angle += longint'(CordicAngle[i]);
      end
      x = x_next;
      y = y_next;
      if (x >= (longint'(1) <<< 25) || x < -(longint'(1) <<< 25) || y >= (longint'(1) <<< 25) ||
          y < -(longint'(1) <<< 25))
        fail($sformatf("bench: rotation leaves 26 bits at iteration %0d (%0d, %0d)", i, x, y));
    end
    result.x_rot = x;
    result.y_rot = y;

    // double-precision rotation of the same sample, as a bound on the fixed-point one
    begin
      real theta;
      real reference_x;
      real reference_y;
      real deviation;
      real magnitude;
      theta = 2.0 * 3.141592653589793 * real'(phase) / real'(longint'(1) <<< PhaseW);
      reference_x = 4.0 * CordicGain * (real'(result.v_i) * $cos(theta) - real'(result.v_q) * $sin(theta));
      reference_y = 4.0 * CordicGain * (real'(result.v_i) * $sin(theta) + real'(result.v_q) * $cos(theta));
      magnitude = $sqrt(reference_x ** 2 + reference_y ** 2);
      deviation = $sqrt((real'(x) - reference_x) ** 2 + (real'(y) - reference_y) ** 2);
      if (deviation > worst_cordic_error) worst_cordic_error = deviation;
      if (deviation > 2.0e-5 * magnitude + 48.0)
        fail($sformatf("bench: rotation (%0d, %0d) is %.1f from the double-precision (%.1f, %.1f)", x, y,
                       deviation, reference_x, reference_y));
    end

    // window weight
    entry = result.offset >>> WindowFracW;
    low = longint'(lane_window[page][entry]);
    high = longint'(lane_window[page][entry+1]);
    result.weight = low + (((high - low) * (result.offset & ((longint'(1) <<< WindowFracW) - 1))) >>> WindowFracW);

    result.out_re = (x * result.weight + 32768) >>> 16;
    result.out_im = (y * result.weight + 32768) >>> 16;
    return result;
  endfunction

  // stimulus queues, one entry a cycle
  function automatic void queue_issue(cfi_das_issue_t value, string label);
    issue_slot_t entry;
    entry.valid = 1'b1;
    entry.issue = value;
    entry.label = label;
    issue_queue.push_back(entry);
  endfunction

  function automatic void queue_idle_issues(int count);
    issue_slot_t entry;
    entry.valid = 1'b0;
    entry.issue = '0;
    entry.label = "";
    repeat (count) issue_queue.push_back(entry);
  endfunction

  function automatic void queue_idle_writes(int count);
    cfi_das_write_t entry;
    entry = '0;
    repeat (count) write_queue.push_back(entry);
  endfunction

  function automatic int sample_value(int pattern, int n, int channel, bit quadrature);
    case (pattern)
      0: return int'($urandom_range(65535)) - 32768;
      1: return ((n + channel + quadrature) % 2) ? 32767 : -32768;
      2: return int'($rtoi(32767.0 * $cos(0.037 * real'(n * (channel + 1)) + (quadrature ? 1.5707963 : 0.0))));
      3: return 0;
      default: return $urandom_range(1) ? 32767 : -32768;
    endcase
  endfunction

  // one record into a half: both slots of every tested lane, with writes to other quads in between
  function automatic void queue_record(int half, int samples, int pattern, int slots_written = 3);
    for (int n = 0; n < samples; n++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (!slots_written[slot]) continue;
        for (int k = 0; k < LanesTested; k++) begin
          cfi_das_write_t entry;
          int lane;
          lane = LaneUnderTest[k];
          entry.valid = 1'b1;
          entry.half = half[0];
          entry.slot = slot[0];
          entry.quad = QuadIdxW'(lane / BeatChannels);
          entry.index = SampleIdxW'(n);
          for (int j = 0; j < BeatChannels; j++) begin
            entry.data[j].i = SampleW'($urandom());
            entry.data[j].q = SampleW'($urandom());
          end
          entry.data[lane%BeatChannels].i = SampleW'(sample_value(pattern, n, lane + Lanes * slot, 1'b0));
          entry.data[lane%BeatChannels].q = SampleW'(sample_value(pattern, n, lane + Lanes * slot, 1'b1));
          write_queue.push_back(entry);
        end
        if ($urandom_range(3) == 0) begin
          cfi_das_write_t other;
          other.valid = 1'b1;
          other.half = half[0];
          other.slot = slot[0];
          other.quad = QuadIdxW'($urandom_range(1, 6));
          other.index = SampleIdxW'(n);
          other.data = {$urandom(), $urandom(), $urandom(), $urandom()};
          write_queue.push_back(other);
        end
      end
    end
    record_samples[half] = samples;
  endfunction

  // geometry pages
  function automatic void element(page_geometry_t geometry, int channel, output real x, output real z,
                                  output real s);
    real centre;
    real angle;
    centre = real'(channel) - 31.5;
    case (geometry.kind)
      GeoConvex: begin
        angle = centre * geometry.span;
        x = geometry.radius * $sin(angle);
        z = geometry.radius * $cos(angle) - geometry.radius;
        s = geometry.radius * angle;
      end
      GeoFarOff: begin
        x = (channel % 2 ? 1.0 : -1.0) * uniform(1500.0, 2040.0);
        z = uniform(-600.0, 600.0);
        s = x;
      end
      GeoCorner: begin
        x = $urandom_range(1) ? -2048.0 : 2047.99998;
        z = $urandom_range(1) ? -2048.0 : 2047.99998;
        s = $urandom_range(1) ? -2048.0 : 2047.99998;
      end
      GeoRandom: begin
        x = uniform(-2000.0, 2000.0);
        z = uniform(-300.0, 300.0);
        s = uniform(-2000.0, 2000.0);
      end
      default: begin
        x = centre * geometry.pitch;
        z = 0.0;
        s = x;
      end
    endcase
  endfunction

  function automatic void make_window(int page, window_e kind);
    page_window[page] = kind;
    for (int i = 0; i < WindowEntries; i++) begin
      real u;
      real value;
      u = real'(i) / 32.0;
      case (kind)
        WinRect: value = 1.0;
        WinHann: value = 0.5 * (1.0 + $cos(3.141592653589793 * u));
        WinHamming: value = 0.54 + 0.46 * $cos(3.141592653589793 * u);
        WinTukey: value = u < 0.5 ? 1.0 : 0.5 * (1.0 + $cos(3.141592653589793 * (2.0 * u - 1.0)));
        WinMax: value = 131071.0 / 65536.0;
        default: value = real'($urandom_range(131071)) / 65536.0;
      endcase
      window[page][i] = WindowW'(longint'(value * 65536.0 + 0.5) > 131071 ? 131071 : longint'(value * 65536.0 + 0.5));
    end
  endfunction

  function automatic void make_page(int page, geometry_e kind);
    page_geometry_t geometry;
    geometry.kind = kind;
    geometry.pitch = kind == GeoPhased ? uniform(0.4, 1.0) : uniform(0.5, 3.0);
    geometry.radius = uniform(100.0, 700.0);
    geometry.span = uniform(0.2, 35.0) * 3.141592653589793 / 180.0 / 31.5;
    page_geometry[page] = geometry;
    for (int k = 0; k < LanesTested; k++)
      for (int slot = 0; slot < Slots; slot++) begin
        real x;
        real z;
        real s;
        element(geometry, LaneUnderTest[k] + Lanes * slot, x, z, s);
        positions[k][page][slot].x = CoordW'(coord(x));
        positions[k][page][slot].z = CoordW'(coord(z));
        positions[k][page][slot].s = CoordW'(coord(s));
      end
  endfunction

  // one focal point of one line, with the aperture rule of its geometry
  function automatic cfi_das_issue_t focal_point(int page, int half, int slot, output string label);
    cfi_das_issue_t value;
    page_geometry_t geometry;
    real angle;
    real depth;
    real origin;
    real x;
    real z;
    real a;
    real range;
    real transmit;
    longint width;
    longint gm;
    int shift;
    geometry = page_geometry[page];
    depth = uniform(0.0, 1000.0);
    transmit = depth + uniform(-8.0, 8.0);
    case (geometry.kind)
      GeoFlatSteered: begin
        angle = uniform(-20.0, 20.0) * 3.141592653589793 / 180.0;
        origin = uniform(-31.5, 31.5) * geometry.pitch;
        x = origin + depth * $sin(angle);
        z = depth * $cos(angle);
        a = x;
        range = depth;
        label = "flat_steered";
      end
      GeoPhased: begin
        case ($urandom_range(3))
          0: angle = 45.0;
          1: angle = -45.0;
          default: angle = uniform(-45.0, 45.0);
        endcase
        angle = angle * 3.141592653589793 / 180.0;
        x = depth * $sin(angle);
        z = depth * $cos(angle);
        a = 0.0;
        range = depth;
        label = "phased";
      end
      GeoConvex: begin
        case ($urandom_range(3))
          0: angle = 30.0;
          1: angle = -30.0;
          default: angle = uniform(-30.0, 30.0);
        endcase
        angle = angle * 3.141592653589793 / 180.0;
        x = (geometry.radius + depth) * $sin(angle);
        z = (geometry.radius + depth) * $cos(angle) - geometry.radius;
        a = geometry.radius * angle;
        range = depth;
        label = "convex";
      end
      GeoFarOff: begin
        x = uniform(-2000.0, 2000.0);
        z = uniform(-1000.0, 2000.0);
        a = uniform(-2000.0, 2000.0);
        range = uniform(0.0, 2000.0);
        label = "far_off";
      end
      GeoCorner: begin
        x = $urandom_range(1) ? -2048.0 : 2047.99998;
        z = $urandom_range(1) ? -2048.0 : 2047.99998;
        a = uniform(-2048.0, 2047.0);
        range = uniform(0.0, 2047.0);
        transmit = $urandom_range(1) ? -2048.0 : 2047.99998;
        label = "corner";
      end
      GeoRandom: begin
        x = uniform(-2048.0, 2047.0);
        z = uniform(-2048.0, 2047.0);
        a = uniform(-2048.0, 2047.0);
        range = uniform(-100.0, 2047.0);
        transmit = uniform(-2048.0, 2047.0);
        label = "random";
      end
      default: begin
        x = uniform(-31.5, 31.5) * geometry.pitch;
        z = depth;
        a = x;
        range = z;
        label = "flat";
      end
    endcase
    value = '0;
    value.tag.valid = 1'b1;
    value.tag.first = $urandom_range(1);
    value.tag.last = $urandom_range(1);
    value.tag.group = $urandom_range(1);
    value.tag.slot = slot[0];
    value.tag.paired = $urandom_range(1);
    value.tag.page = page[0];
    value.tag.shift = ShiftW'($urandom());
    value.half = half[0];
    value.samples = SamplesW'(record_samples[half]);
    value.mask = {$urandom(), $urandom()} | {$urandom(), $urandom()};
    case ($urandom_range(5))
      0: value.rho = '0;
      1: value.rho = RhoMax;
      default: value.rho = RhoW'($urandom_range(32'h4000_0000));
    endcase
    value.x = CoordW'(coord(x));
    value.z = CoordW'(coord(z));
    value.t = CoordW'(coord(transmit));
    value.psi = PhaseW'($urandom());
    value.a = CoordW'(coord(a));
    half_width(longint'($urandom_range(16'hFFFF)), coord(range), longint'($urandom_range(32'h1000, 32'h80000)),
               width, gm, shift);
    value.half_width = HalfWidthW'(width);
    value.recip = RecipW'(gm);
    value.recip_shift = RecipShiftW'(shift);

    // most points are moved in time onto the record of one tested lane
    if ($urandom_range(9) < 7 && geometry.kind != GeoCorner) begin
      int k;
      longint root;
      longint target;
      longint transmit_time;
      k = $urandom_range(LanesTested - 1);
      root = root_of(value, positions[k][page][slot]);
      target = longint'($urandom_range(0, (record_samples[half] - 1) * TauUnit - 1));
      transmit_time = target - root;
      if (transmit_time >= -(longint'(1) <<< 27) && transmit_time < (longint'(1) <<< 27))
        value.t = CoordW'(transmit_time);
    end
    return value;
  endfunction

  // the aperture offset U of tested lane k for a given distance
  function automatic longint offset_for(cfi_das_issue_t value, longint distance);
    return (distance * longint'(value.recip)) >>> (int'(value.recip_shift) + 4);
  endfunction

  // moves the aperture centre so that D of lane k is the half-width plus a few LSB, on either side
  function automatic void place_on_edge(inout cfi_das_issue_t value, input int k, int beyond);
    cfi_das_pos_t position;
    longint distance;
    position = positions[k][value.tag.page][value.tag.slot];
    distance = longint'(value.half_width) + longint'(beyond);
    if ($urandom_range(1) && longint'(position.s) + distance < (longint'(1) <<< 27))
      value.a = CoordW'(longint'(position.s) + distance);
    else if (longint'(position.s) - distance >= -(longint'(1) <<< 27))
      value.a = CoordW'(longint'(position.s) - distance);
    else value.a = CoordW'(longint'(position.s) + distance);
  endfunction

  // a half-width of exactly width, with alpha 0 so that h_min gives it
  function automatic void set_half_width(inout cfi_das_issue_t value, input longint width);
    longint actual;
    longint gm;
    int shift;
    half_width(0, 0, width, actual, gm, shift);
    value.half_width = HalfWidthW'(actual);
    value.recip = RecipW'(gm);
    value.recip_shift = RecipShiftW'(shift);
  endfunction

  // moves T so that tau of lane k is exactly the given value
  function automatic bit place_tau(inout cfi_das_issue_t value, input int k, longint tau);
    longint transmit_time;
    transmit_time = tau - root_of(value, positions[k][value.tag.page][value.tag.slot]);
    if (transmit_time < -(longint'(1) <<< 27) || transmit_time >= (longint'(1) <<< 27)) return 0;
    value.t = CoordW'(transmit_time);
    return 1;
  endfunction

  function automatic void set_channel(inout cfi_das_issue_t value, input int k, bit enabled);
    value.mask[LaneUnderTest[k]+Lanes*value.tag.slot] = enabled;
  endfunction

  // a point whose aperture admits lane k with a wide half-width
  function automatic void open_aperture(inout cfi_das_issue_t value, input int k);
    longint width;
    longint gm;
    int shift;
    half_width(longint'(16'h4000), longint'(1) <<< 27, longint'(32'h1000), width, gm, shift);
    value.half_width = HalfWidthW'(width);
    value.recip = RecipW'(gm);
    value.recip_shift = RecipShiftW'(shift);
    value.a = positions[k][value.tag.page][value.tag.slot].s;
    set_channel(value, k, 1'b1);
  endfunction

  // random and extreme focal points against one half
  function automatic void queue_batch(int half, int count);
    for (int i = 0; i < count; i++) begin
      cfi_das_issue_t value;
      string label;
      int k;
      int slot;
      int page;
      slot = $urandom_range(1);
      page = $urandom_range(1);
      value = focal_point(page, half, slot, label);
      k = $urandom_range(LanesTested - 1);
      case ($urandom_range(19))
        0: begin
          open_aperture(value, k);
          void'(place_tau(value, k, 0));
          label = {label, " first_sample"};
        end
        1: begin
          open_aperture(value, k);
          void'(place_tau(value, k, longint'(record_samples[half] - 2) * TauUnit + TauUnit - 1));
          label = {label, " last_sample"};
        end
        2: begin
          open_aperture(value, k);
          void'(place_tau(value, k, longint'(record_samples[half] - 1) * TauUnit));
          label = {label, " past_last"};
        end
        3: begin
          open_aperture(value, k);
          void'(place_tau(value, k, -longint'($urandom_range(1, 3))));
          label = {label, " before_first"};
        end
        4: begin
          set_channel(value, k, 1'b1);
          place_on_edge(value, k, -1);
          label = {label, " u_below_one"};
        end
        5: begin
          set_channel(value, k, 1'b1);
          place_on_edge(value, k, 0);
          label = {label, " u_at_one"};
        end
        11: begin
          set_channel(value, k, 1'b1);
          place_on_edge(value, k, int'($urandom_range(0, 4)) - 2);
          if (!place_tau(value, k, longint'($urandom_range(0, (record_samples[half] - 1) * TauUnit - 1))))
            set_channel(value, k, 1'b0);
          label = {label, " near_edge"};
        end
        6: begin
          open_aperture(value, k);
          set_channel(value, k, 1'b0);
          label = {label, " masked"};
        end
        7, 8, 9, 10: begin
          open_aperture(value, k);
          if ($urandom_range(1)) value.a = CoordW'(longint'(value.a) + longint'($urandom_range(0, 1 << 20)) - (1 << 19));
        end
        default: ;
      endcase
      queue_issue(value, label);
      if ($urandom_range(7) == 0) queue_idle_issues($urandom_range(1, 3));
    end
  endfunction

  // Channels at D = H - 1, H and H + 1 for half-widths that are not powers of two and for two that are, with
  // a rectangular window on page 0 and a Hamming window on page 1, whose last entries are not zero.
  task automatic edge_ties(int half);
    longint widths[$];
    drain();
    make_window(0, WinRect);
    make_window(1, WinHamming);
    widths = '{longint'('h30000), longint'('h50000), longint'('h30001), longint'('h1001), longint'('h4_0403),
               longint'('h7FF_FFFF), longint'('h40000), longint'('h1000)};
    repeat (4) widths.push_back(longint'($urandom_range(32'h1001, 32'h7FF_FFFE)) | 1);
    foreach (widths[i])
      for (int page = 0; page < Pages; page++)
        for (int k = 0; k < LanesTested; k++)
          for (int beyond = -1; beyond <= 1; beyond++) begin
            cfi_das_issue_t value;
            string label;
            value = focal_point(page, half, $urandom_range(1), label);
            set_half_width(value, widths[i]);
            set_channel(value, k, 1'b1);
            place_on_edge(value, k, beyond);
            if (!place_tau(value, k, longint'($urandom_range(0, (record_samples[half] - 1) * TauUnit - 1))))
              fail("bench: edge point not placed on the record");
            queue_issue(value, page == 0 ? "edge rect" : "edge hamming");
          end
    drain();
  endtask

  // focal points whose tested channels all contribute zero, for buffers that hold no record
  function automatic void queue_zero_batch(int count);
    for (int i = 0; i < count; i++) begin
      cfi_das_issue_t value;
      string label;
      int half;
      int slot;
      int page;
      half = $urandom_range(1);
      slot = $urandom_range(1);
      page = $urandom_range(1);
      record_samples[half] = 64 + $urandom_range(1984);
      value = focal_point(page, half, slot, label);
      for (int k = 0; k < LanesTested; k++) begin
        case ($urandom_range(3))
          0: set_channel(value, k, 1'b0);
          1: begin
            set_channel(value, k, 1'b1);
            value.a = CoordW'(longint'(positions[k][page][slot].s) > 0 ? -(longint'(1) <<< 27) : (longint'(1) <<< 27) - 1);
            value.half_width = HalfWidthW'(HalfWidthMin);
            value.recip = RecipW'(1 << 20);
            value.recip_shift = RecipShiftW'(12);
          end
          default: ;
        endcase
      end

      // a point that one channel would read is moved off its record unless that channel is off anyway
      for (int k = 0; k < LanesTested; k++) begin
        contribution_t probe;
        probe = contribution_probe(k, value);
        if (probe.reason == "inside") begin
          if (!place_tau(value, k, $urandom_range(1) ? -longint'($urandom_range(1, 1000)) :
                                   longint'(record_samples[half] - 1) * TauUnit + longint'($urandom_range(0, 100000))))
            set_channel(value, k, 1'b0);
        end
      end
      for (int k = 0; k < LanesTested; k++)
        if (contribution_probe(k, value).reason == "inside") set_channel(value, k, 1'b0);
      queue_issue(value, {label, " unwritten"});
    end
  endfunction

  // the zero decision alone, without reading the mirror
  function automatic contribution_t contribution_probe(int k, cfi_das_issue_t value);
    contribution_t result;
    cfi_das_pos_t position;
    longint distance;
    longint n0;
    position = positions[k][value.tag.page][value.tag.slot];
    result.tau = longint'(value.t) + root_of(value, position);
    n0 = result.tau >>> 16;
    distance = longint'(position.s) - longint'(value.a);
    if (distance < 0) distance = -distance;
    result.distance = distance;
    result.width = longint'(value.half_width);
    result.offset = offset_for(value, distance);
    if (!value.mask[LaneUnderTest[k]+Lanes*value.tag.slot]) result.reason = "masked";
    else if (distance >= result.width) result.reason = "aperture";
    else if (result.tau < 0) result.reason = "before_record";
    else if (n0 > longint'(value.samples) - 2) result.reason = "past_record";
    else result.reason = "inside";
    return result;
  endfunction

  // one cycle of the bench: reads and writes reach the RAMs, outputs are checked, the next inputs are driven
  always @(negedge clk_i) begin
    if (rst_ni) begin
      while (flights.size() > 0 && flights[0].read_edge <= edge_count) begin
        flight_t flight;
        expectation_t expectation;
        flight = flights.pop_front();
        if (flight.read_edge < edge_count) fail("bench: a read was evaluated late");
        foreach (write_flights[i])
          if (write_flights[i].ram_edge == edge_count && write_flights[i].write.half == flight.issue.half)
            fail("bench: a write and a read meet on one half in one cycle");
        for (int k = 0; k < LanesTested; k++)
          expectation.value[k] = contribution(k, flight.issue, flight.positions[k], flight.window);
        expectation.due_edge = flight.due_edge;
        expectation.label = flight.label;
        expectations.push_back(expectation);
      end

      while (write_flights.size() > 0 && write_flights[0].ram_edge <= edge_count) begin
        write_flight_t flight;
        flight = write_flights.pop_front();
        for (int k = 0; k < LanesTested; k++) begin
          int lane;
          lane = LaneUnderTest[k];
          if (int'(flight.write.quad) == lane / BeatChannels) begin
            record_i[k][flight.write.half][flight.write.slot][flight.write.index] =
                int'($signed(flight.write.data[lane%BeatChannels].i));
            record_q[k][flight.write.half][flight.write.slot][flight.write.index] =
                int'($signed(flight.write.data[lane%BeatChannels].q));
            record_written[k][flight.write.half][flight.write.slot][flight.write.index] = 1'b1;
          end
        end
      end

      // a cycle without a valid issue due leaves zero, as the reset does
      if (expectations.size() == 0 || expectations[0].due_edge != edge_count) begin
        for (int k = 0; k < LanesTested; k++) begin
          if (lane_out[k] !== '0)
            fail($sformatf("lane %0d: output %h in a cycle with no valid issue", LaneUnderTest[k], lane_out[k]));
        end
        idle_outputs_checked++;
      end

      while (expectations.size() > 0 && expectations[0].due_edge <= edge_count) begin
        expectation_t expectation;
        expectation = expectations.pop_front();
        if (expectation.due_edge < edge_count) fail("bench: an output was checked late");
        for (int k = 0; k < LanesTested; k++) begin
          contribution_t value;
          longint seen_re;
          longint seen_im;
          value = expectation.value[k];
          seen_re = longint'(lane_out[k].re);
          seen_im = longint'(lane_out[k].im);
          outputs_checked++;
          count_value(value, expectation.label);
          if ($isunknown(lane_out[k]))
            fail($sformatf("lane %0d %s: output unknown (%s)", LaneUnderTest[k], expectation.label, value.reason));
          else if (seen_re != value.out_re || seen_im != value.out_im)
            fail($sformatf("lane %0d %s: output (%0d, %0d), expected (%0d, %0d), %s, tau %0d, U %0d, w %0d, v (%0d, %0d)",
                           LaneUnderTest[k], expectation.label, seen_re, seen_im, value.out_re, value.out_im,
                           value.reason, value.tau, value.offset, value.weight, value.v_i, value.v_q));
          if (!value.zero) nonzero_checked++;
        end
      end

      if (issue_queue.size() > 0) begin
        issue_slot_t entry;
        entry = issue_queue.pop_front();
        issue <= entry.issue;
        if (entry.valid) begin
          flight_t flight;
          flight.issue = entry.issue;
          flight.positions = positions;
          flight.window = window;
          flight.read_edge = edge_count + 1 + LaneReadLatency;
          flight.due_edge = edge_count + LaneLatency;
          flight.label = entry.label;
          flights.push_back(flight);
          for (int k = 0; k < LanesTested; k++) begin
            contribution_t value;
            value = contribution_probe(k, entry.issue);
            tau_expected[k].push_back(value.tau);
            tau_double_expected[k].push_back(real'(entry.issue.t) / real'(TauUnit) + root_exact(k, entry.issue));
          end
          count_labels(entry.label);
        end
      end else begin
        issue <= '0;
      end

      if (write_queue.size() > 0) begin
        cfi_das_write_t entry;
        entry = write_queue.pop_front();
        write <= entry;
        if (entry.valid) begin
          write_flight_t flight;
          flight.write = entry;
          flight.ram_edge = edge_count + 1 + LaneWriteLatency;
          write_flights.push_back(flight);
        end
      end else begin
        write <= '0;
      end
    end else if (reset_edges > 1) begin
      for (int k = 0; k < LanesTested; k++)
        if (lane_out[k] !== '0) fail($sformatf("lane %0d: output %h in reset", LaneUnderTest[k], lane_out[k]));
    end
  end

  int reset_edges;

  always @(posedge clk_i) reset_edges <= rst_ni ? 0 : reset_edges + 1;

  // double-precision distance of lane k's element from the focal point
  function automatic real root_exact(int k, cfi_das_issue_t value);
    cfi_das_pos_t position;
    real dx;
    real dz;
    position = positions[k][value.tag.page][value.tag.slot];
    dx = (real'(value.x) - real'(position.x)) / real'(TauUnit);
    dz = (real'(value.z) - real'(position.z)) / real'(TauUnit);
    return $sqrt(dx * dx + dz * dz);
  endfunction

  // kinds of case met, from the values themselves
  function automatic void count_value(contribution_t value, string label);
    category[value.reason]++;
    if (value.reason == "inside" && value.tau == 0) category["first_sample"]++;
    if (value.reason == "inside" && value.tau == (value.samples - 1) * TauUnit - 1) category["last_sample"]++;
    if (value.reason == "past_record" && value.tau == (value.samples - 1) * TauUnit) category["one_past_last"]++;
    if (value.reason == "before_record" && value.tau >= -3) category["just_before_first"]++;
    if (value.reason == "aperture" && value.distance == value.width) begin
      category["u_at_one"]++;
      if ((value.width & (value.width - 1)) != 0) category["u_at_one, H not a power of two"]++;
    end
    if (value.reason == "aperture" && value.distance == value.width + 1) category["u_one_past"]++;
    if (value.reason != "masked" && value.reason != "aperture" && value.distance == value.width - 1) begin
      category["u_below_one"]++;
      if (value.offset == 65535) category["u_below_one, U = 2^16 - 1"]++;
    end
    if (label == "edge rect" || label == "edge hamming") begin
      if (value.distance == value.width && value.reason == "aperture")
        category[{label, (value.width & (value.width - 1)) != 0 ? " at H" : " at H a power of two"}]++;
      if (value.distance == value.width - 1 && value.reason == "inside" && value.weight != 0 &&
          (value.out_re != 0 || value.out_im != 0))
        category[{label, " one inside, weighted"}]++;
    end
    if (label.len() >= 15 && label.substr(label.len() - 15, label.len() - 1) == "reader_handover")
      category[{"reader_handover ", value.reason}]++;
    if (label.len() >= 15 && label.substr(label.len() - 15, label.len() - 1) == "writer_handover")
      category[{"writer_handover ", value.reason}]++;
  endfunction

  function automatic void count_labels(string label);
    string word;
    word = "";
    for (int i = 0; i <= label.len(); i++) begin
      if (i == label.len() || label[i] == " ") begin
        if (word.len() > 0) category[{"point ", word}]++;
        word = "";
      end else begin
        word = {word, label.substr(i, i)};
      end
    end
  endfunction

  always @(posedge clk_i) begin
    edge_count <= edge_count + 1;
    if (edge_count == WatchdogCycles) begin
      $display("TEST FAILED: watchdog at %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  task automatic wait_queues();
    while (issue_queue.size() > 0 || write_queue.size() > 0) @(posedge clk_i);
  endtask

  task automatic drain();
    wait_queues();
    repeat (LaneLatency + 8) @(posedge clk_i);
  endtask

  function automatic window_e random_window();
    return window_e'($urandom_range(WinMax));
  endfunction

  task automatic new_geometry(geometry_e first, geometry_e second);
    drain();
    make_page(0, first);
    make_page(1, second);
    make_window(0, random_window());
    make_window(1, random_window());
  endtask

  // the reader's last issue of a half, then the writer's first write of it on the earliest edge the
  // latency match allows; the read must return the old record
  task automatic reader_handover(int half);
    cfi_das_issue_t value;
    string label;
    int k;
    drain();
    k = 0;
    value = focal_point(0, half, 0, label);
    open_aperture(value, k);
    if (!place_tau(value, k, longint'($urandom_range(0, 65535)))) fail("bench: reader handover point not placed");
    queue_issue(value, "reader_handover");
    queue_idle_writes(LaneReadLatency);
    queue_record(half, 64, 0, 1);
    drain();
  endtask

  // the writer's last write of a half, then the reader's first issue on the earliest edge the latency
  // match allows; the read must return the new record
  task automatic writer_handover(int half);
    cfi_das_issue_t value;
    string label;
    int k;
    int writes;
    drain();
    queue_record(half, 64, 2, 1);

    // the last write must be the sample that the tested lane reads
    k = LanesTested - 1;
    while (int'(write_queue[$].quad) != LaneUnderTest[k] / BeatChannels) void'(write_queue.pop_back());
    writes = write_queue.size();
    value = focal_point(0, half, 0, label);
    open_aperture(value, k);
    if (!place_tau(value, k, 62 * TauUnit + longint'($urandom_range(0, 65535))))
      fail("bench: writer handover point not placed");
    queue_idle_issues(writes - LaneReadLatency + 1);
    queue_issue(value, "writer_handover");
    drain();
  endtask

  // Reset with issues in flight. Their outputs are lost, the buffers keep their records, and the first cycle
  // after reset carries a write into each half.
  task automatic reset_in_traffic(int half);
    drain();
    queue_batch(half, 80);
    repeat ($urandom_range(5, LaneLatency + 20)) @(posedge clk_i);
    rst_ni <= 1'b0;
    issue_queue.delete();
    write_queue.delete();
    flights.delete();
    expectations.delete();
    write_flights.delete();
    for (int k = 0; k < LanesTested; k++) begin
      tau_expected[k].delete();
      tau_double_expected[k].delete();
    end
    repeat ($urandom_range(2, 6)) @(posedge clk_i);
    for (int n = 0; n < 4; n++) first_write(n % 2 ? 1 - half : half, n / 2);
    rst_ni <= 1'b1;
    category["resets in traffic"]++;
    drain();
    queue_batch(half, 150);
    queue_batch(1 - half, 150);
    drain();
  endtask

  // one sample of both tested lanes' slot 0, at the head of the write queue
  function automatic void first_write(int half, int index);
    cfi_das_write_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.half = half[0];
    entry.index = SampleIdxW'(index);
    for (int j = 0; j < BeatChannels; j++) entry.data[j] = $urandom();
    for (int k = 0; k < LanesTested; k++) begin
      entry.quad = QuadIdxW'(LaneUnderTest[k] / BeatChannels);
      write_queue.push_back(entry);
    end
  endfunction

  initial begin
    int batches;
    if (!$value$plusargs("batches=%d", batches)) batches = 12;
    void'($value$plusargs("print_limit=%d", print_limit));
    if ($test$plusargs("random_init")) $display("random start state");
    issue = '0;
    write = '0;
    make_page(0, GeoFlat);
    make_page(1, GeoPhased);
    make_window(0, WinRect);
    make_window(1, WinHann);
    record_samples[0] = 2048;
    record_samples[1] = 2048;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    // nothing written yet, every tested channel forced to zero
    queue_zero_batch(200);
    drain();

    // first record, then records into one half while the other is read
    queue_record(0, 64 + $urandom_range(1984), 0);
    drain();
    for (int batch = 0; batch < batches; batch++) begin
      int read_half;
      read_half = batch % 2;
      new_geometry(geometry_e'(batch % 7), geometry_e'((batch + 3) % 7));
      queue_record(1 - read_half, 64 + $urandom_range(1984), batch % 5);
      queue_batch(read_half, 400);
      drain();
    end

    // the corners of the phased and convex sets at the largest record
    new_geometry(GeoPhased, GeoConvex);
    queue_record(0, 2048, 0);
    drain();
    queue_batch(0, 400);
    drain();
    edge_ties(0);

    reset_in_traffic(0);
    reset_in_traffic(1);

    reader_handover(0);
    reader_handover(1);
    writer_handover(0);
    writer_handover(1);
    drain();

    $display("outputs checked: %0d (%0d nonzero), read positions checked: %0d, idle cycles checked: %0d",
             outputs_checked, nonzero_checked, tau_checked, idle_outputs_checked);
    foreach (category[name]) $display("  %s %0d", name, category[name]);
    $display("worst read-position error: %.3e samples against the double-precision delay (bound %.3e)",
             worst_tau_error, TauBound);
    $display("worst rotation deviation from double precision: %.1f LSB", worst_cordic_error);
    for (int k = 0; k < LanesTested; k++)
      if (tau_expected[k].size() != 0)
        fail($sformatf("lane %0d: %0d read positions never shown on the probe", LaneUnderTest[k],
                       tau_expected[k].size()));
    begin
      string needed[$];
      needed = '{"masked", "aperture", "before_record", "past_record", "inside", "first_sample", "last_sample",
                 "one_past_last", "just_before_first", "u_below_one", "u_at_one", "u_one_past",
                 "u_at_one, H not a power of two", "u_below_one, U = 2^16 - 1", "edge rect at H",
                 "edge hamming at H", "edge rect at H a power of two", "edge hamming at H a power of two",
                 "edge rect one inside, weighted", "edge hamming one inside, weighted", "point near_edge",
                 "point unwritten",
                 "point phased", "point convex", "point flat", "point flat_steered", "point far_off",
                 "point corner", "point random", "reader_handover inside", "writer_handover inside",
                 "resets in traffic"};
      foreach (needed[i])
        if (!category.exists(needed[i])) fail($sformatf("no case of kind %s was checked", needed[i]));
    end
    if (tau_checked == 0) fail("no read position was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
