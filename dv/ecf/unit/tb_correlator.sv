module tb_correlator;

  import cfi_ecf_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int ColumnLatency = 5;
  localparam int ForwardLatency = 2;

  typedef enum int {
    DataRandom,
    DataFullScale,
    DataSmall,
    DataZero,
    DataSingle,
    DataMinimum
  } data_kind_e;

  class block_expect;
    cfi_ecf_cfg_t cfg;
    longint c_re[FramesMax][FramesMax];
    longint c_im[FramesMax][FramesMax];
    longint trace;
  endclass

  logic clk_i = 1'b0;
  logic rst_ni;

  logic s_valid_i;
  logic s_ready_o;
  cfi_ecf_beat_t s_beat_i;
  logic m_valid_o;
  logic m_ready_i;
  cfi_ecf_beat_t m_beat_o;
  logic store_free_i;
  logic col_write_o;
  logic [FrameIdxW-1:0] col_index_o;
  cfi_ecf_corr_t [FramesMax-1:0] col_data_o;
  logic col_last_o;
  logic [TraceW-1:0] col_trace_o;
  cfi_ecf_cfg_t col_cfg_o;

  always #1 clk_i = ~clk_i;

  cfi_ecf_correlator dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_valid_i   (s_valid_i),
      .s_ready_o   (s_ready_o),
      .s_beat_i    (s_beat_i),
      .m_valid_o   (m_valid_o),
      .m_ready_i   (m_ready_i),
      .m_beat_o    (m_beat_o),
      .store_free_i(store_free_i),
      .col_write_o (col_write_o),
      .col_index_o (col_index_o),
      .col_data_o  (col_data_o),
      .col_last_o  (col_last_o),
      .col_trace_o (col_trace_o),
      .col_cfg_o   (col_cfg_o)
  );

  // handshake rules, reset check and input driver
  `include "cfi_unit_ports.svh"
  `CFI_ASSERT(ColumnsOnlyWhenFree, col_write_o |-> store_free_i)

  block_expect expected_blocks[$];
  cfi_ecf_beat_t expected_beats[$];
  int errors;
  int cycle;
  int last_progress;
  int blocks_driven;
  int blocks_checked;
  int columns_checked;
  int beats_checked;
  int next_column;
  int ready_percent = 100;
  int hold_percent = 0;
  int hold_max = 0;
  int hold_count;
  bit count_stalls;
  int stall_cycles;
  int store_hold_cycles;
  int column_latency_min = 1 << 30;
  int column_latency_max;
  int forward_latency_min = 1 << 30;
  int beat_in_cycles[$];
  int last_in_cycles[$];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  // store model: busy from the edge after the last column for a random time
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      store_free_i <= 1'b0;
      hold_count = $urandom_range(20);
    end else if (col_last_o) begin
      store_free_i <= 1'b0;
      if (hold_percent > 0 && $urandom_range(99) < hold_percent) begin
        hold_count = $urandom_range(hold_max);
      end else begin
        hold_count = $urandom_range(3);
      end
    end else if (!store_free_i) begin
      if (hold_count == 0) begin
        store_free_i <= 1'b1;
      end else begin
        hold_count--;
      end
    end
  end

  // output backpressure
  always @(posedge clk_i) begin
    m_ready_i <= ($urandom_range(99) < ready_percent);
  end

  // progress, stalls and latency bookkeeping
  always @(negedge clk_i) begin
    cycle++;
  end

  always @(posedge clk_i) begin
    if (s_valid_i && s_ready_o) begin
      beat_in_cycles.push_back(cycle);
      if (s_beat_i.mark.block_last) last_in_cycles.push_back(cycle);
      last_progress = cycle;
    end
    if (count_stalls && s_valid_i && !s_ready_o) stall_cycles++;
    if (dut.in_valid && dut.hold_for_store) store_hold_cycles++;
    if (cycle - last_progress > WatchdogCycles) begin
      $display("TEST FAILED: no progress for %0d cycles", WatchdogCycles);
      $finish;
    end
  end

  // forwarded samples, unchanged and in order
  always @(posedge clk_i) begin
    if (rst_ni && m_valid_o && m_ready_i) begin
      if (expected_beats.size() == 0) begin
        fail("forwarded beat with none expected");
      end else begin
        automatic cfi_ecf_beat_t want = expected_beats.pop_front();
        automatic int in_cycle = beat_in_cycles.pop_front();
        if (m_beat_o !== want) begin
          fail($sformatf("forwarded beat %0d: got %h, expected %h", beats_checked, m_beat_o, want));
        end
        if (cycle - in_cycle < forward_latency_min) forward_latency_min = cycle - in_cycle;
      end
      beats_checked++;
      last_progress = cycle;
    end
  end

  // handed-over columns against the bench's own sums
  always @(posedge clk_i) begin
    if (rst_ni && col_write_o) begin
      if (expected_blocks.size() == 0) begin
        fail("column written with no block expected");
      end else begin
        automatic block_expect block = expected_blocks[0];
        automatic int frames = int'(block.cfg.frames);
        if (!store_free_i) fail("column written while the store is busy");
        if (int'(col_index_o) != next_column) begin
          fail($sformatf("block %0d: column %0d written, expected %0d", blocks_checked, col_index_o,
                         next_column));
        end
        for (int n = 0; n < FramesMax; n++) begin
          automatic longint want_re = (n <= next_column) ? block.c_re[n][next_column] : 0;
          automatic longint want_im = (n <= next_column) ? block.c_im[n][next_column] : 0;
          if (longint'(col_data_o[n].re) != want_re || longint'(col_data_o[n].im) != want_im) begin
            fail($sformatf("block %0d: C[%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", blocks_checked, n,
                           next_column, longint'(col_data_o[n].re), longint'(col_data_o[n].im), want_re,
                           want_im));
          end
        end
        if (col_last_o != (next_column == frames - 1)) begin
          fail($sformatf("block %0d: col_last %0b on column %0d of %0d", blocks_checked, col_last_o,
                         next_column, frames));
        end
        columns_checked++;
        next_column++;
        if (col_last_o) begin
          automatic int in_cycle = last_in_cycles.pop_front();
          if (longint'(col_trace_o) != block.trace) begin
            fail($sformatf("block %0d: trace %0d, expected %0d", blocks_checked, col_trace_o,
                           block.trace));
          end
          if (col_cfg_o !== block.cfg) begin
            fail($sformatf("block %0d: cfg %h, expected %h", blocks_checked, col_cfg_o, block.cfg));
          end
          if (cycle - in_cycle < column_latency_min) column_latency_min = cycle - in_cycle;
          if (cycle - in_cycle > column_latency_max) column_latency_max = cycle - in_cycle;
          void'(expected_blocks.pop_front());
          blocks_checked++;
          next_column = 0;
        end
      end
      last_progress = cycle;
    end
  end

  function automatic cfi_ecf_iq_t make_sample(data_kind_e kind, int p, int n, int single_p, int single_n);
    cfi_ecf_iq_t x;
    case (kind)
      DataFullScale: begin
        x.i = ($urandom_range(1) != 0) ? 16'sh8000 : 16'sh7FFF;
        x.q = ($urandom_range(1) != 0) ? 16'sh8000 : 16'sh7FFF;
        if ($urandom_range(3) == 0) x = '{i: 16'sh8000, q: 16'sh8000};
      end
      DataSmall: begin
        x.i = 16'($signed($urandom_range(6)) - 3);
        x.q = 16'($signed($urandom_range(6)) - 3);
      end
      DataZero: x = '0;
      DataSingle: x = (p == single_p && n == single_n) ? '{i: 16'sh8000, q: 16'sh1234} : '0;
      DataMinimum: x = '{i: 16'sh8000, q: 16'sh8000};
      default: x = $urandom();
    endcase
    return x;
  endfunction

  // one block: the expected sums are formed here from the samples as they are generated
  task automatic drive_block(int frames, int pixels, data_kind_e kind);
    block_expect block = new();
    cfi_ecf_iq_t ensemble[FramesMax];
    cfi_ecf_iq_t samples[$];
    logic [95:0] cfg_bits = {$urandom(), $urandom(), $urandom()};
    int single_p = $urandom_range(pixels - 1);
    int single_n = $urandom_range(frames - 1);
    block.cfg = cfg_bits[$bits(cfi_ecf_cfg_t)-1:0];
    block.cfg.frames = FramesW'(frames);
    block.cfg.pixels = PixelsW'(pixels);
    block.trace = 0;
    for (int n = 0; n < FramesMax; n++) begin
      for (int m = 0; m < FramesMax; m++) begin
        block.c_re[n][m] = 0;
        block.c_im[n][m] = 0;
      end
    end
    for (int p = 0; p < pixels; p++) begin
      for (int m = 0; m < frames; m++) begin
        ensemble[m] = make_sample(kind, p, m, single_p, single_n);
        samples.push_back(ensemble[m]);
        for (int n = 0; n <= m; n++) begin
          longint ar = longint'(ensemble[n].i);
          longint ai = longint'(ensemble[n].q);
          longint br = longint'(ensemble[m].i);
          longint bi = longint'(ensemble[m].q);
          block.c_re[n][m] += ar * br + ai * bi;
          block.c_im[n][m] += ai * br - ar * bi;
        end
        block.trace += longint'(ensemble[m].i) * longint'(ensemble[m].i)
                       + longint'(ensemble[m].q) * longint'(ensemble[m].q);
      end
    end
    expected_blocks.push_back(block);
    blocks_driven++;
    send_block(block.cfg, samples, frames, pixels);
  endtask

  task automatic send_block(cfi_ecf_cfg_t cfg, ref cfi_ecf_iq_t samples[$], input int frames,
                            input int pixels);
    for (int p = 0; p < pixels; p++) begin
      for (int m = 0; m < frames; m++) begin
        cfi_ecf_beat_t beat;
        beat.cfg = cfg;
        beat.iq = samples.pop_front();
        beat.mark.block_first = (p == 0 && m == 0);
        beat.mark.block_last = (p == pixels - 1 && m == frames - 1);
        beat.mark.pixel_first = (m == 0);
        beat.mark.pixel_last = (m == frames - 1);
        expected_beats.push_back(beat);
        drive_beat(beat);
      end
    end
  endtask

  task automatic wait_idle();
    int quiet = 0;
    s_valid_i <= 1'b0;
    while (quiet < 40) begin
      @(posedge clk_i);
      if (expected_blocks.size() == 0 && expected_beats.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic run_blocks(int count, int frames, int pixels, data_kind_e kind);
    for (int b = 0; b < count; b++) begin
      drive_block(frames, pixels, kind);
    end
  endtask

  initial begin
    int random_frames;
    int random_pixels;
    s_valid_i = 1'b0;
    s_beat_i = '0;
    m_ready_i = 1'b1;
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    // full rate at a fixed configuration: no input stall is allowed
    count_stalls = 1'b1;
    run_blocks(3, 8, 64, DataRandom);
    run_blocks(3, 32, 64, DataRandom);
    wait_idle();
    count_stalls = 1'b0;
    if (stall_cycles != 0) fail($sformatf("%0d input stall cycles at full rate", stall_cycles));
    if (column_latency_min != ColumnLatency) begin
      fail($sformatf("last column %0d cycles after the last beat, expected %0d", column_latency_min,
                     ColumnLatency));
    end
    if (forward_latency_min != ForwardLatency) begin
      fail($sformatf("forward latency %0d cycles, expected %0d", forward_latency_min, ForwardLatency));
    end

    // backpressure on both sides and a store that holds off
    gap_percent = 20;
    ready_percent = 70;
    hold_percent = 50;
    hold_max = 6000;
    run_blocks(2, 8, 64, DataRandom);
    run_blocks(2, 9, 64, DataRandom);
    run_blocks(2, 32, 64, DataRandom);
    run_blocks(1, 9, 64, DataFullScale);
    run_blocks(1, 32, 64, DataSmall);
    run_blocks(1, 8, 64, DataZero);
    run_blocks(1, 16, 64, DataSingle);
    for (int b = 0; b < 4; b++) begin
      random_frames = $urandom_range(FramesMax, FramesMin);
      random_pixels = $urandom_range(BlockMax / random_frames, PixelsMin);
      if (random_pixels > 300) random_pixels = $urandom_range(300, PixelsMin);
      drive_block(random_frames, random_pixels, DataRandom);
    end

    // N lowered from 32 to 16 on the next block
    run_blocks(1, 32, 96, DataRandom);
    run_blocks(1, 16, 80, DataRandom);

    // the widest sums: every sample at the negative full scale, N = 8 with P = 2048
    gap_percent = 0;
    ready_percent = 100;
    hold_percent = 0;
    run_blocks(1, 8, 2048, DataMinimum);

    // a block followed by nothing is still handed over
    run_blocks(1, 12, 70, DataRandom);
    wait_idle();

    if (store_hold_cycles == 0) fail("the store never held the last pixel back");
    if (blocks_checked != blocks_driven) begin
      fail($sformatf("%0d of %0d blocks handed over", blocks_checked, blocks_driven));
    end
    $display("blocks %0d, columns %0d, beats %0d, last column %0d to %0d cycles after the last beat",
             blocks_checked, columns_checked, beats_checked, column_latency_min, column_latency_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
