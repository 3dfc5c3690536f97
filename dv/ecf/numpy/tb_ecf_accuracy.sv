`timescale 1ns / 1ps

module tb_ecf_accuracy;

  import cfi_ecf_pkg::*;

  localparam real PowerLimitDb = 0.5;
  localparam real PhaseLimit = 2.0;
  localparam real ExactLimitDb = 1.0;
  localparam real TargetPercent = 99.0;
  localparam real PhaseScale = 2048.0 / 3.14159265358979323846;
  localparam int unsigned CtrlEnable = 1 << CtrlEnableBit;
  localparam int unsigned CtrlCommit = 1 << CtrlCommitBit;

  logic clk;
  logic rst_n;

  logic s_tvalid;
  logic s_tready;
  logic [31:0] s_tdata;
  logic [TuserInW-1:0] s_tuser;
  logic m_tvalid;
  logic m_tready;
  logic [31:0] m_tdata;
  logic [TuserOutW-1:0] m_tuser;
  logic m_tlast;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_done;
  logic irq_error;

  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  cfi_ecf_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tuser_i (s_tuser),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tlast_o (m_tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_done_o     (irq_done),
      .irq_error_o    (irq_error)
  );

  // case file
  int frames, pixels, vectors, iters, adaptive, rank, rank_min, rank_max, tau, warm, start_page, gain;
  int blocks, exact;
  int start_re[VectorsMax][FramesMax];
  int start_im[VectorsMax][FramesMax];
  int block_rank[$];
  int block_warm[$];
  real ref_power[$];
  real ref_phase[$];
  real ref_exact[$];
  logic [31:0] beats[$];

  function automatic bit read_case(string path);
    int fd;
    string line;
    string word;
    int pixel_lines;
    int expected_beats;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("error: cannot open case file %s", path);
      return 0;
    end
    foreach (start_re[j, n]) begin
      start_re[j][n] = 0;
      start_im[j][n] = 0;
    end
    pixel_lines = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "config") begin
        if ($sscanf(line, "config %d %d %d %d %d %d %d %d %d %d %d %d %d %d", frames, pixels, vectors, iters,
                    adaptive, rank, rank_min, rank_max, tau, warm, start_page, gain, blocks, exact) != 14) begin
          $display("error: bad config line: %s", line);
          return 0;
        end
      end else if (word == "start") begin
        int j, n, re, im;
        if ($sscanf(line, "start %d %d %d %d", j, n, re, im) != 4 || j >= VectorsMax || n >= FramesMax) begin
          $display("error: bad start line: %s", line);
          return 0;
        end
        start_re[j][n] = re;
        start_im[j][n] = im;
      end else if (word == "block") begin
        int b, k, w;
        if ($sscanf(line, "block %d %d %d", b, k, w) != 3 || b != block_rank.size()) begin
          $display("error: bad block line: %s", line);
          return 0;
        end
        block_rank.push_back(k);
        block_warm.push_back(w);
      end else if (word == "samples") begin
        int count;
        if ($sscanf(line, "samples %d", count) != 1) begin
          $display("error: bad samples line: %s", line);
          return 0;
        end
        for (int index = 0; index < count; index++) begin
          int bytes[4];
          foreach (bytes[b]) bytes[b] = $fgetc(fd);
          if (bytes[3] < 0) begin
            $display("error: case file %s ends after %0d of %0d beats", path, index, count);
            return 0;
          end
          beats.push_back({8'(bytes[3]), 8'(bytes[2]), 8'(bytes[1]), 8'(bytes[0])});
        end
        break;
      end else begin
        real power, phase, power_exact;
        int fields;
        power_exact = 0.0;
        if (exact != 0) fields = $sscanf(line, "%f %f %f", power, phase, power_exact) - 1;
        else fields = $sscanf(line, "%f %f", power, phase);
        if (fields != 2) begin
          $display("error: bad pixel line: %s", line);
          return 0;
        end
        ref_power.push_back(power);
        ref_phase.push_back(phase);
        ref_exact.push_back(power_exact);
        pixel_lines++;
      end
    end
    $fclose(fd);
    expected_beats = blocks * pixels * frames;
    if (block_rank.size() != blocks || pixel_lines != blocks * pixels || beats.size() != expected_beats) begin
      $display("error: case file %s is incomplete: %0d blocks, %0d pixels, %0d beats", path, block_rank.size(),
               pixel_lines, beats.size());
      return 0;
    end
    return 1;
  endfunction

  // apb master
  task automatic apb_access(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  int errors;

  task automatic apb_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b1, addr, data, rdata, error);
    if (error) begin
      $display("error: write of %h to %h refused", data, addr);
      errors++;
    end
  endtask

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, data, error);
    if (error) begin
      $display("error: read of %h refused", addr);
      errors++;
    end
  endtask

  // input stream, frame-major, with random gaps
  int gap_percent;
  int stall_percent;
  bit streaming;
  int sent;

  initial begin
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    sent = 0;
    wait (streaming);
    while (sent < beats.size()) begin
      int in_block;
      @(negedge clk);
      if ($urandom_range(99) < gap_percent) begin
        s_tvalid = 1'b0;
      end else begin
        in_block = sent % (pixels * frames);
        s_tvalid = 1'b1;
        s_tdata = beats[sent];
        s_tuser[TuserBlockBit] = (in_block == 0);
        s_tuser[TuserFrameBit] = (in_block % pixels == 0);
      end
      @(posedge clk);
      if (s_tvalid && s_tready) sent++;
    end
    @(negedge clk);
    s_tvalid = 1'b0;
  end

  // output stream with random backpressure
  initial begin
    m_tready = 1'b0;
    wait (streaming);
    forever begin
      @(negedge clk);
      m_tready = $urandom_range(99) >= stall_percent;
    end
  end

  // output beats, checked for order and markers, gathered per pixel
  int taken;
  int order_errors;
  int rank_errors;
  int extra_beats;
  real power_seen[$];
  real phase_seen[$];
  longint sum_power;
  longint lag_re;
  longint lag_im;
  int previous_i;
  int previous_q;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && m_tvalid === 1'b1 && m_tready === 1'b1) begin
      int per_block;
      int block;
      int in_block;
      int sample;
      int pixel;
      int yi;
      int yq;
      per_block = pixels * frames;
      if (taken >= blocks * per_block) begin
        if (extra_beats < 10) $display("error: beat %0d after the last block: %h", taken, m_tdata);
        extra_beats++;
      end else begin
        block = taken / per_block;
        in_block = taken % per_block;
        pixel = in_block / frames;
        sample = in_block % frames;
        if (m_tuser[TuserPixelBit] !== (sample == 0) || m_tuser[TuserFirstBit] !== (in_block == 0)
            || m_tlast !== (in_block == per_block - 1)) begin
          if (order_errors < 20)
            $display("error: block %0d pixel %0d sample %0d: tuser %b tlast %b", block, pixel, sample, m_tuser,
                     m_tlast);
          order_errors++;
        end
        if (int'(m_tuser[TuserRankLsb+:RankW]) != block_rank[block]) begin
          if (in_block == 0)
            $display("error: block %0d: rank %0d on the output, %0d in the same-algorithm chain", block,
                     m_tuser[TuserRankLsb+:RankW], block_rank[block]);
          rank_errors++;
        end
        yi = int'($signed(m_tdata[15:0]));
        yq = int'($signed(m_tdata[31:16]));
        if (sample == 0) begin
          sum_power = 0;
          lag_re = 0;
          lag_im = 0;
        end else begin
          lag_re += longint'(yi) * previous_i + longint'(yq) * previous_q;
          lag_im += longint'(yq) * previous_i - longint'(yi) * previous_q;
        end
        sum_power += longint'(yi) * yi + longint'(yq) * yq;
        previous_i = yi;
        previous_q = yq;
        if (sample == frames - 1) begin
          power_seen.push_back(real'(sum_power) / real'(frames));
          phase_seen.push_back(PhaseScale * $atan2(real'(lag_im), real'(lag_re)));
        end
      end
      taken++;
    end
  end

  function automatic real decibels(real power);
    return 10.0 * $log10(power);
  endfunction

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // every pixel against the references
  task automatic judge();
    int total;
    int hits;
    int exact_hits;
    real worst_power;
    real worst_phase;
    real worst_exact;
    real percent;
    real exact_percent;
    total = blocks * pixels;
    hits = 0;
    exact_hits = 0;
    worst_power = 0.0;
    worst_phase = 0.0;
    worst_exact = 0.0;
    for (int index = 0; index < total; index++) begin
      real power_error;
      real phase_error;
      real exact_error;
      bit hit;
      if (index >= power_seen.size()) begin
        $display("miss: block %0d pixel %0d: no output", index / pixels, index % pixels);
        continue;
      end
      power_error = power_seen[index] > 0.0 ? absolute(decibels(power_seen[index]) - ref_power[index]) : 999.0;
      phase_error = phase_seen[index] - ref_phase[index];
      while (phase_error > 2048.0) phase_error -= 4096.0;
      while (phase_error < -2048.0) phase_error += 4096.0;
      phase_error = absolute(phase_error);
      exact_error = power_seen[index] > 0.0 ? absolute(decibels(power_seen[index]) - ref_exact[index]) : 999.0;
      if (power_error > worst_power) worst_power = power_error;
      if (phase_error > worst_phase) worst_phase = phase_error;
      hit = power_error <= PowerLimitDb && phase_error <= PhaseLimit;
      if (hit) hits++;
      if (exact != 0) begin
        if (exact_error > worst_exact) worst_exact = exact_error;
        if (exact_error <= ExactLimitDb) exact_hits++;
      end
      if (!hit || (exact != 0 && exact_error > ExactLimitDb)) begin
        string note;
        note = "";
        if (exact != 0) note = $sformatf(" exact filter %.3f dB (error %.3f)", ref_exact[index], exact_error);
        $display(
            "miss: block %0d pixel %0d power %.3f dB (same algorithm %.3f, error %.3f) phase %.2f (%.2f, error %.2f)%s",
            index / pixels, index % pixels, power_seen[index] > 0.0 ? decibels(power_seen[index]) : -999.0,
            ref_power[index], power_error, phase_seen[index], ref_phase[index], phase_error,
            note);
      end
    end
    percent = 100.0 * real'(hits) / real'(total);
    $display("accuracy: %.2f%% of %0d pixels within %.1f dB and %.0f LSB of the same-algorithm chain", percent,
             total, PowerLimitDb, PhaseLimit);
    $display("accuracy: worst power error %.3f dB, worst phase error %.2f LSB", worst_power, worst_phase);
    if (percent < TargetPercent) begin
      $display("error: same-algorithm target missed");
      errors++;
    end
    if (exact != 0) begin
      exact_percent = 100.0 * real'(exact_hits) / real'(total);
      $display("accuracy: %.2f%% of %0d pixels within %.1f dB of the exact filter, worst %.3f dB", exact_percent,
               total, ExactLimitDb, worst_exact);
      if (exact_percent < TargetPercent) begin
        $display("error: exact-filter target missed");
        errors++;
      end
    end
  endtask

  initial begin
    string path;
    logic [31:0] value;
    longint unsigned watchdog;
    longint unsigned cycles;

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    streaming = 1'b0;
    errors = 0;
    taken = 0;
    order_errors = 0;
    rank_errors = 0;
    extra_beats = 0;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 10;
    if (!$value$plusargs("case=%s", path)) begin
      $display("TEST FAILED: no +case= given");
      $finish;
    end
    if (!read_case(path)) begin
      $display("TEST FAILED");
      $finish;
    end
    $display("accuracy case %s: N=%0d P=%0d K=%0d I=%0d adaptive %0d k=%0d k_min=%0d k_max=%0d tau=%0d warm %0d",
             path, frames, pixels, vectors, iters, adaptive, rank, rank_min, rank_max, tau, warm);
    $display("accuracy case %s: start page %0d, gain %0d, %0d blocks, %0d beats, %0d blocks start warm", path,
             start_page, gain, blocks, beats.size(), block_warm.sum());

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // start page, shadows, commit while disabled, then enable
    for (int j = 0; j < vectors; j++)
      for (int n = 0; n < frames; n++)
        apb_write(ApbAddrW'(RegStartBase + start_page * RegStartPageStride + j * RegStartVectorStride + 4 * n),
                  {16'(start_im[j][n]), 16'(start_re[j][n])});
    apb_write(RegFrames, 32'(frames));
    apb_write(RegPixels, 32'(pixels));
    apb_write(RegSubspace, 32'(vectors | (iters << SubspaceItersLsb)));
    apb_write(RegRank, 32'(rank | (adaptive << RankAdaptiveBit) | (rank_min << RankMinLsb)
                           | (rank_max << RankMaxLsb)));
    apb_write(RegTau, 32'(tau));
    apb_write(RegStart, 32'(warm << StartWarmBit | start_page << StartPageBit));
    apb_write(RegGain, 32'(gain));
    apb_write(RegControl, CtrlCommit);
    repeat (4) @(posedge clk);
    apb_read(RegControl, value);
    if (value[CtrlCommitBit]) begin
      $display("error: commit still pending");
      errors++;
    end
    apb_read(RegIrqStatus, value);
    if (value[IrqConfig]) begin
      $display("error: commit refused");
      errors++;
    end
    apb_write(RegControl, CtrlEnable);

    streaming = 1'b1;
    watchdog = 64'(beats.size()) * 8 + 64'(blocks) * 40000 + 200000;
    cycles = 0;
    while (taken < beats.size() && cycles < watchdog) begin
      @(posedge clk);
      cycles++;
    end
    if (taken < beats.size()) begin
      $display("error: watchdog after %0d cycles: %0d of %0d beats in, %0d out", cycles, sent, beats.size(),
               taken);
      errors++;
    end
    repeat (200) @(posedge clk);
    $display("accuracy: %0d beats in, %0d out in %0d cycles", sent, taken, cycles);

    judge();
    if (order_errors != 0 || rank_errors != 0 || extra_beats != 0) begin
      $display("error: %0d beats with wrong markers, %0d with a wrong rank, %0d extra", order_errors, rank_errors,
               extra_beats);
      errors++;
    end

    // counters and the last block's status
    apb_read(RegBlocksDone, value);
    if (value != 32'(blocks)) begin
      $display("error: BLOCKS_DONE %0d, expected %0d", value, blocks);
      errors++;
    end
    apb_read(RegBlocksDropped, value);
    if (value != 0) begin
      $display("error: BLOCKS_DROPPED %0d", value);
      errors++;
    end
    apb_read(RegStrayBeats, value);
    if (value != 0) begin
      $display("error: STRAY_BEATS %0d", value);
      errors++;
    end
    apb_read(RegSaturated, value);
    if (value != 0) begin
      $display("error: SATURATED %0d, the gain leaves 6 dB of headroom in both chains", value);
      errors++;
    end
    apb_read(RegLastBlock, value);
    if (!value[LastValidBit] || int'(value[LastRankLsb+:RankW]) != block_rank[blocks-1]) begin
      $display("error: LAST_BLOCK %h, expected valid with rank %0d", value, block_rank[blocks-1]);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
