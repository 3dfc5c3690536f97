`timescale 1ns / 1ps

module tb_clutter;

  import cfi_pkg::*;
  import cfi_model_pkg::*;
  import cfi_tb_pkg::*;

  localparam real PhaseLimit = 2.0;
  localparam real PowerLimitDb = 0.5;
  localparam real TargetPercent = 99.0;

  logic clk;

  cfi_clock_if clock_if (.clk(clk));
  cfi_axis_if axis_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_apb_if apb_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );
  cfi_axi_if axi_if (
    .clk  (clk),
    .rst_n(clock_if.rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  cfi_tb_dut #(
    .AxiAddrW(40),
    .AxiId   (TbAxiId)
  ) u_dut (
    .clk     (clk),
    .clock_if(clock_if),
    .axis_if (axis_if),
    .axi_if  (axi_if),
    .apb_if  (apb_if)
  );

  // records by byte address from the write channels, where W beats may lead their AW
  logic [31:0] written[longint unsigned];
  longint unsigned burst_addr[$];
  int burst_len[$];
  logic [127:0] beat_data[$];
  logic [15:0] beat_strb[$];
  int beat_index;

  always @(posedge clk) begin
    if (clock_if.rst_n === 1'b1) begin
      if (axi_if.awvalid === 1'b1 && axi_if.awready === 1'b1) begin
        burst_addr.push_back(axi_if.awaddr);
        burst_len.push_back(int'(axi_if.awlen));
      end
      if (axi_if.wvalid === 1'b1 && axi_if.wready === 1'b1) begin
        beat_data.push_back(axi_if.wdata);
        beat_strb.push_back(axi_if.wstrb);
      end
      while (burst_addr.size() != 0 && beat_data.size() != 0) begin
        automatic logic [127:0] data = beat_data.pop_front();
        automatic logic [15:0] strb = beat_strb.pop_front();
        for (int lane = 0; lane < RecordsPerBeat; lane++)
          if (strb[4*lane+:4] == 4'hF) written[burst_addr[0] + 16 * beat_index + 4 * lane] = data[32*lane+:32];
        beat_index++;
        if (beat_index > burst_len[0]) begin
          void'(burst_addr.pop_front());
          void'(burst_len.pop_front());
          beat_index = 0;
        end
      end
    end
  end

  // case file
  int ensemble, order, gates, beams, groups, axial, lateral;
  cfi_basis_t basis;
  logic [31:0] samples[$];
  real expected_phase[int][int];
  real expected_power[int][int];

  function automatic bit read_case(string path);
    int fd;
    string line;
    string word;
    int coef_count = 0;
    int expected_count = 0;
    bit in_samples = 0;
    bit in_expected = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open case file %s", path);
      return 0;
    end
    foreach (basis[k, n]) basis[k][n] = 0;
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "config") begin
        if ($sscanf(line, "config %d %d %d %d %d %d %d", ensemble, order, gates, beams, groups, axial,
                    lateral) != 7) begin
          $error("bad config line: %s", line);
          return 0;
        end
      end else if (word == "coef") begin
        int k, n;
        logic [CoefW-1:0] value;
        if ($sscanf(line, "coef %d %d %h", k, n, value) != 3 || k > OrderMax || n >= EnsMax) begin
          $error("bad coefficient line: %s", line);
          return 0;
        end
        basis[k][n] = int'($signed(value));
        coef_count++;
      end else if (word == "samples") begin
        in_samples = 1;
      end else if (word == "expected") begin
        in_samples = 0;
        in_expected = 1;
      end else if (word == "end") begin
        break;
      end else if (in_samples) begin
        logic [31:0] tdata;
        if ($sscanf(line, "%h", tdata) != 1) begin
          $error("bad sample line: %s", line);
          return 0;
        end
        samples.push_back(tdata);
      end else if (in_expected) begin
        int l, g;
        real phase, power;
        if ($sscanf(line, "%d %d %f %f", l, g, phase, power) != 4) begin
          $error("bad expected line: %s", line);
          return 0;
        end
        expected_phase[l][g] = phase;
        expected_power[l][g] = power;
        expected_count++;
      end
    end
    $fclose(fd);
    if (coef_count != (order + 1) * ensemble || samples.size() != ensemble * gates * beams * groups
        || expected_phase.size() != groups * beams || expected_count != groups * beams * gates) begin
      $error("case file %s is incomplete", path);
      return 0;
    end
    return 1;
  endfunction

  initial begin
    string path;
    string label;
    cfi_env env;
    cfi_cfg_t cfg;
    int refused;
    int total;
    int hits;
    int group_size;
    real worst_phase;
    real worst_power;
    real percent;

    clock_if.rst_n = 1'b0;
    if (!$value$plusargs("case=%s", path)) begin
      $display("TEST FAILED: no +case= given");
      $finish;
    end
    if (!read_case(path)) begin
      $display("TEST FAILED");
      $finish;
    end
    label = $sformatf("E=%0d order=%0d G=%0d B=%0d F=%0d Ka=%0d Kl=%0d", ensemble, order, gates, beams, groups,
                      axial, lateral);
    $display("clutter case %s: %s", path, label);

    env = new(clock_if, axis_if, apb_if, axi_if, TbAxiId);
    env.test_name = "clutter";
    // the result must not depend on flow control, so run with gaps and write backpressure
    env.stream.gap_percent = 10;
    env.memory.aw_ready_percent = 70;
    env.memory.w_ready_percent = 70;
    env.memory.b_delay_max = 20;
    env.start();
    env.reset_dut();

    cfg = cfi_tb_cfg::fixed(ensemble, order, gates, beams, groups, axial, lateral);
    env.load_basis(int'(cfg.page), basis, refused);
    if (refused != 0) cfi_tb_report::error($sformatf("%0d coefficient writes refused", refused));
    env.program_cfg(cfg);
    env.commit();
    env.enable();

    // one group per slot, samples in stream order
    group_size = ensemble * gates * beams;
    for (int group_index = 0; group_index < groups; group_index++) begin
      automatic cfi_tb_group group = new();
      for (int index = 0; index < group_size; index++) begin
        cfi_beat_t beat;
        automatic int sample = group_index * group_size + index;
        beat.tdata = samples[sample];
        beat.tuser[1] = (index == 0);
        beat.tuser[0] = (index % (gates * beams) == 0);
        group.beats.push_back(beat);
      end
      group.label = $sformatf("clutter group %0d", group_index);
      env.send(group);
    end
    env.wait_drained();

    // every gate against the double-precision chain
    total = 0;
    hits = 0;
    worst_phase = 0.0;
    worst_power = 0.0;
    for (int l = 0; l < groups * beams; l++) begin
      for (int g = 0; g < gates; g++) begin
        automatic longint unsigned addr = cfg.grid_base + longint'(l) * cfg.line_pitch + 4 * g;
        logic [31:0] record;
        int phase;
        int power;
        real phase_error;
        real power_error;
        total++;
        if (!written.exists(addr)) begin
          cfi_tb_report::error($sformatf("line %0d gate %0d: no record written", l, g));
          continue;
        end
        record = written[addr];
        phase = int'($signed(record[RecPhaseLsb+:PhaseW]));
        power = int'(record[RecPowerLsb+:PowerW]);
        phase_error = real'(phase) - expected_phase[l][g];
        while (phase_error > 2048.0) phase_error -= 4096.0;
        while (phase_error < -2048.0) phase_error += 4096.0;
        phase_error = phase_error < 0.0 ? -phase_error : phase_error;
        // code 16 log2(P) + 160 to decibels
        power_error = (real'(power - 160) / 16.0 - $ln(expected_power[l][g]) / $ln(2.0)) * 10.0 * $log10(2.0);
        power_error = power_error < 0.0 ? -power_error : power_error;
        if (phase_error > worst_phase) worst_phase = phase_error;
        if (power_error > worst_power) worst_power = power_error;
        if (phase_error <= PhaseLimit && power_error <= PowerLimitDb) begin
          hits++;
        end else begin
          $display("miss: line %0d gate %0d phase %0d expected %.3f (%.3f LSB) power code %0d expected %.4e LSB^2 (%.3f dB)",
                   l, g, phase, expected_phase[l][g], phase_error, power, expected_power[l][g], power_error);
        end
      end
    end
    percent = total > 0 ? 100.0 * real'(hits) / real'(total) : 0.0;
    $display("clutter: %s %.2f%% within", label, percent);
    $display("clutter: worst phase error %.3f LSB, worst power error %.3f dB over %0d gates", worst_phase,
             worst_power, total);
    if (total != groups * beams * gates || percent < TargetPercent)
      cfi_tb_report::error($sformatf("clutter target missed: %.2f%% of %0d gates within", percent, total));
    env.check_registers();
    env.scoreboard.report_leftovers();
    env.conclude();
  end

endmodule
