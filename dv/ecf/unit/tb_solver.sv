module tb_solver;

  import cfi_ecf_pkg::*;
  import cfi_ecf_model_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int PixelsTest = 96;

  typedef enum int {
    DataRandom,
    DataFullScale,
    DataRank,
    DataZero,
    DataSingle
  } data_kind_e;

  // one block as the bench drives it, and what the model expects of it
  class block_t;
    int id;
    cfi_ecf_cfg_t cfg;
    data_kind_e data;
    int data_rank;
    longint c_re[32][32];
    longint c_im[32][32];
    longint trace;
    bit timed;
    logic [BasisRowW-1:0] basis_rows[32];
    int rank;
    cfi_ecf_status_t status;
    logic [RitzW-1:0] ritz[8];
    bit started_warm;
    int start_cycle;
    longint h_re[8][8];
    longint h_im[8][8];
    bit zero[8];
    bit enable_low;
    bit abort;
    bit stall;
    logic [StartRowW-1:0] start_rows[32];
  endclass

  logic clk_i = 1'b0;
  logic rst_ni;

  logic enable_i;
  logic store_free_o;
  logic col_write_i;
  logic [FrameIdxW-1:0] col_index_i;
  cfi_ecf_corr_t [FramesMax-1:0] col_data_i;
  logic col_last_i;
  logic [TraceW-1:0] col_trace_i;
  cfi_ecf_cfg_t col_cfg_i;
  logic start_read_o;
  logic [StartAddrW-1:0] start_addr_o;
  logic start_grant_i;
  logic [StartRowW-1:0] start_data_i;
  logic start_release_o;
  logic start_release_page_o;
  logic basis_write_o;
  logic basis_page_o;
  logic [BasisAddrW-1:0] basis_addr_o;
  logic [BasisRowW-1:0] basis_data_o;
  logic page_release_i;
  logic page_release_page_i;
  logic publish_valid_o;
  logic publish_ready_i;
  cfi_ecf_publish_t publish_o;
  logic status_valid_o;
  cfi_ecf_status_t status_o;
  logic [VectorsMax-1:0][RitzW-1:0] ritz_o;
  logic warm_valid_o;

  always #1 clk_i = ~clk_i;

  cfi_ecf_solver dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .store_free_o        (store_free_o),
      .col_write_i         (col_write_i),
      .col_index_i         (col_index_i),
      .col_data_i          (col_data_i),
      .col_last_i          (col_last_i),
      .col_trace_i         (col_trace_i),
      .col_cfg_i           (col_cfg_i),
      .start_read_o        (start_read_o),
      .start_addr_o        (start_addr_o),
      .start_grant_i       (start_grant_i),
      .start_data_i        (start_data_i),
      .start_release_o     (start_release_o),
      .start_release_page_o(start_release_page_o),
      .basis_write_o       (basis_write_o),
      .basis_page_o        (basis_page_o),
      .basis_addr_o        (basis_addr_o),
      .basis_data_o        (basis_data_o),
      .page_release_i      (page_release_i),
      .page_release_page_i (page_release_page_i),
      .publish_valid_o     (publish_valid_o),
      .publish_ready_i     (publish_ready_i),
      .publish_o           (publish_o),
      .status_valid_o      (status_valid_o),
      .status_o            (status_o),
      .ritz_o              (ritz_o),
      .warm_valid_o        (warm_valid_o)
  );

  cfi_ecf_solver_model model;
  block_t expected[$];
  int errors;
  int checked;
  int cycle;
  int last_write_cycle;
  bit grant_random;
  bit ready_random;
  int release_delay_max;
  logic [StartRowW-1:0] start_pages[2][32];
  logic [BasisRowW-1:0] basis_pages[2][32];
  int jacobi_start_cycle;
  int jacobi_cycles[9];

  // solve time and store hold of the chapter, without the Jacobi time
  function automatic int iteration_cycles(int n, int k);
    return k * n + (k * k + 113 * k - 74) / 2;
  endfunction

  function automatic int solve_cycles(int n, int k, int i);
    return 2 * n + 27 + i * iteration_cycles(n, k) + k * n + k * (k + 1) / 2 + k * k;
  endfunction

  function automatic int hold_cycles(int n, int k, int i);
    return n + 1 + i * iteration_cycles(n, k) + k * n;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // start-basis store, data in the cycle after the grant
  always_ff @(posedge clk_i) begin
    if (start_read_o && start_grant_i) begin
      start_data_i <= start_pages[start_addr_o[StartAddrW-1]][start_addr_o[FrameIdxW-1:0]];
    end else begin
      start_data_i <= 'x;
    end
  end

  always @(negedge clk_i) begin
    start_grant_i   <= grant_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    publish_ready_i <= ready_random ? ($urandom_range(0, 2) != 0) : 1'b1;
  end

  // basis pages of the filter, released in publication order after a delay
  int release_page[$];
  int release_time[$];

  always_ff @(posedge clk_i) begin
    if (basis_write_o) begin
      basis_pages[basis_page_o][basis_addr_o] <= basis_data_o;
    end
  end

  always @(negedge clk_i) begin
    page_release_i <= 1'b0;
    if ((release_page.size() > 0) && (cycle >= release_time[0])) begin
      page_release_i <= 1'b1;
      page_release_page_i <= release_page[0][0];
      void'(release_page.pop_front());
      void'(release_time.pop_front());
    end
  end

  // jacobi time of each K, measured at its ports
  always @(posedge clk_i) begin
    if (rst_ni && dut.u_jacobi.start_i) begin
      jacobi_start_cycle = cycle;
    end
    if (rst_ni && dut.u_jacobi.done_o) begin
      int k;
      k = int'(dut.cfg_q.vectors);
      if ((jacobi_cycles[k] >= 0) && (jacobi_cycles[k] != cycle - jacobi_start_cycle)) begin
        $error("jacobi time at K = %0d changed from %0d to %0d", k, jacobi_cycles[k], cycle - jacobi_start_cycle);
        errors++;
      end
      jacobi_cycles[k] = cycle - jacobi_start_cycle;
    end
  end

  // the matrix handed to the Rayleigh-Ritz unit, and the zeroed columns, against the model
  always @(posedge clk_i) begin
    if (rst_ni && dut.u_jacobi.h_write_i && expected.size() > 0) begin
      int i;
      int j;
      i = int'(dut.u_jacobi.h_row_i);
      j = int'(dut.u_jacobi.h_col_i);
      if (longint'(dut.u_jacobi.h_re_i) != expected[0].h_re[i][j] ||
          longint'(dut.u_jacobi.h_im_i) != expected[0].h_im[i][j]) begin
        $error("block %0d: H[%0d][%0d] is %0d %0d, expected %0d %0d", expected[0].id, i, j,
               dut.u_jacobi.h_re_i, dut.u_jacobi.h_im_i, expected[0].h_re[i][j], expected[0].h_im[i][j]);
        errors++;
      end
    end
    if (rst_ni && dut.u_jacobi.start_i && expected.size() > 0) begin
      for (int j = 0; j < int'(expected[0].cfg.vectors); j++) begin
        if (dut.u_jacobi.zero_i[j] != expected[0].zero[j]) begin
          $error("block %0d: column %0d zeroed %b, expected %b", expected[0].id, j, dut.u_jacobi.zero_i[j],
                 expected[0].zero[j]);
          errors++;
        end
      end
    end
  end

  // publication check against the model
  always @(posedge clk_i) begin
    if (rst_ni && publish_valid_o && publish_ready_i) begin
      block_t b;
      logic [BasisRowW-1:0] row;
      if (expected.size() == 0) begin
        $error("publication without a block");
        errors++;
      end else begin
        b = expected.pop_front();
        check_time(b);
        if (!status_valid_o || !start_release_o) begin
          $error("block %0d: status or start release missing at publication", b.id);
          errors++;
        end
        if (start_release_page_o != b.cfg.start_page) begin
          $error("block %0d: start page %0d released, expected %0d", b.id, start_release_page_o, b.cfg.start_page);
          errors++;
        end
        if (publish_o.rank != RankW'(b.rank) || status_o != b.status) begin
          $error("block %0d: rank %0d status %h, expected rank %0d status %h", b.id, publish_o.rank, status_o,
                 b.rank, b.status);
          errors++;
        end
        for (int j = 0; j < VectorsMax; j++) begin
          if (ritz_o[j] != b.ritz[j]) begin
            $error("block %0d: ritz %0d is %0d, expected %0d", b.id, j, ritz_o[j], b.ritz[j]);
            errors++;
          end
        end
        for (int n = 0; n < int'(b.cfg.frames); n++) begin
          row = basis_pages[publish_o.page][n];
          if (row !== b.basis_rows[n]) begin
            $error("block %0d (%s): basis row %0d\n  seen     %h\n  expected %h", b.id, cfi_ecf_cfg_string(b.cfg),
                   n, row, b.basis_rows[n]);
            errors++;
            break;
          end
        end
        invariants(b, publish_o.page);
        release_page.push_back(publish_o.page);
        release_time.push_back(cycle + $urandom_range(0, release_delay_max));
        checked++;
      end
    end
  end

  // model-free rules on every publication
  task automatic invariants(block_t b, logic page);
    int k;
    int kk;
    int zero;
    k = int'(publish_o.rank);
    kk = int'(b.cfg.vectors);
    zero = int'(status_o.zero_columns);
    if (k > kk - 2) begin
      $error("block %0d: rank %0d above K - 2", b.id, k);
      errors++;
    end
    if (b.cfg.rank_mode == RankFixed && b.trace != 0 && k != int'(b.cfg.rank)) begin
      $error("block %0d: fixed rank %0d published as %0d", b.id, b.cfg.rank, k);
      errors++;
    end
    if (b.trace == 0 && (k != 0 || zero != kk || status_o.exponent != 0)) begin
      $error("block %0d: zero C gives rank %0d, %0d zeroed, exponent %0d", b.id, k, zero, status_o.exponent);
      errors++;
    end
    for (int n = 0; n < int'(b.cfg.frames); n++) begin
      for (int j = kk - zero; j < VectorsMax; j++) begin
        if (basis_pages[page][n][BasisWordW*j+:BasisWordW] != '0) begin
          $error("block %0d: vector %0d of row %0d is not zero", b.id, j, n);
          errors++;
        end
      end
    end
  endtask

  // solve time and store hold of timed blocks
  bit hold_watch;
  int hold_expected;

  always @(negedge clk_i) begin
    if (rst_ni && hold_watch && store_free_o) begin
      if (cycle - last_write_cycle != hold_expected) begin
        $error("store held %0d cycles, expected %0d", cycle - last_write_cycle, hold_expected);
        errors++;
      end
      $display("Hold = %0d cycles", cycle - last_write_cycle);
      hold_watch = 0;
    end
  end

  // solve time of a block from idle, and the interval between publications of queued blocks, at the
  // publication edge
  int last_publish_cycle;
  int rate_checks;

  function automatic int formula_cycles(block_t b);
    return solve_cycles(int'(b.cfg.frames), int'(b.cfg.vectors), int'(b.cfg.iters)) +
        jacobi_cycles[int'(b.cfg.vectors)];
  endfunction

  function automatic void check_time(block_t b);
    int t;
    int formula;
    formula = formula_cycles(b);
    if (b.timed) begin
      t = cycle + 1 - b.start_cycle;
      $display("T(%0d, %0d, %0d) = %0d cycles, J(%0d) = %0d, formula %0d", b.cfg.frames, b.cfg.vectors,
               b.cfg.iters, t, b.cfg.vectors, jacobi_cycles[int'(b.cfg.vectors)], formula);
      if (t != formula) begin
        $error("block %0d: solve time %0d, formula %0d", b.id, t, formula);
        errors++;
      end
      if (b.cfg.frames == 32 && b.cfg.vectors == 8 && b.cfg.iters == 8 && t > 8192) begin
        $error("T(32, 8, 8) = %0d is above 8,192 cycles", t);
        errors++;
      end
    end else if (!grant_random && !ready_random && last_publish_cycle >= 0 &&
                 b.start_cycle <= last_publish_cycle) begin
      t = cycle + 1 - last_publish_cycle;
      rate_checks++;
      if (t != formula) begin
        $error("block %0d: published %0d cycles after the block before it, formula %0d", b.id, t, formula);
        errors++;
      end
    end
    last_publish_cycle = cycle + 1;
  endfunction

  // start pages: cosines of period 16 frames, random values, or vectors of only a few independent directions
  typedef enum int {
    PageCosine,
    PageRandom,
    PageDependent
  } page_kind_e;

  // blocks driven and the start cases they exercise
  int block_count;

  int warm_starts;
  int warm_zero_starts;
  int warm_refused;
  int zeroed_blocks;

  // Module tasks are inlined at every call in Verilator, with their fixed loops unrolled, which gave this
  // bench one function that took over half an hour to compile. Class methods are compiled once.
  class bench_steps;

    // correlation of a block of P pixels
    task automatic make_c(block_t b, int pixels);
      int n;
      int s_re[32];
      int s_im[32];
      int mode_re[8][32];
      int mode_im[8][32];
      n = int'(b.cfg.frames);
      foreach (b.c_re[r, c]) begin
        b.c_re[r][c] = 0;
        b.c_im[r][c] = 0;
      end
      for (int r = 0; r < 8; r++) begin
        for (int m = 0; m < 32; m++) begin
          mode_re[r][m] = $urandom_range(0, 2 * 255) - 255;
          mode_im[r][m] = $urandom_range(0, 2 * 255) - 255;
        end
      end
      for (int p = 0; p < pixels; p++) begin
        for (int m = 0; m < 32; m++) begin
          s_re[m] = 0;
          s_im[m] = 0;
        end
        for (int m = 0; m < n; m++) begin
          unique case (b.data)
            DataRandom: begin
              s_re[m] = $urandom_range(0, 2 * 4095) - 4095;
              s_im[m] = $urandom_range(0, 2 * 4095) - 4095;
            end
            DataFullScale: begin
              s_re[m] = $urandom_range(0, 1) ? 32767 : -32768;
              s_im[m] = $urandom_range(0, 1) ? 32767 : -32768;
            end
            DataSingle: begin
              if (p == pixels / 2 && m == n / 3) begin
                s_re[m] = 1234;
                s_im[m] = -321;
              end
            end
            default: begin
            end
          endcase
        end
        // the rank-limited data uses the same weights for every frame of a pixel
        if (b.data == DataRank) begin
          for (int m = 0; m < 32; m++) begin
            s_re[m] = 0;
            s_im[m] = 0;
          end
          for (int r = 0; r < b.data_rank; r++) begin
            int wr;
            int wi;
            wr = $urandom_range(0, 2 * 15) - 15;
            wi = $urandom_range(0, 2 * 15) - 15;
            for (int m = 0; m < n; m++) begin
              s_re[m] += wr * mode_re[r][m] - wi * mode_im[r][m];
              s_im[m] += wr * mode_im[r][m] + wi * mode_re[r][m];
            end
          end
        end
        for (int c = 0; c < n; c++) begin
          for (int r = 0; r <= c; r++) begin
            b.c_re[r][c] += longint'(s_re[r]) * s_re[c] + longint'(s_im[r]) * s_im[c];
            b.c_im[r][c] += longint'(s_re[r]) * s_im[c] - longint'(s_im[r]) * s_re[c];
          end
        end
      end
      b.trace = 0;
      for (int m = 0; m < n; m++) begin
        b.trace += b.c_re[m][m];
      end
    endtask

    task automatic fill_page(int page, page_kind_e kind);
      for (int n = 0; n < 32; n++) begin
        for (int j = 0; j < 8; j++) begin
          logic [15:0] re;
          logic [15:0] im;
          unique case (kind)
            PageCosine: begin
              re = 16'($rtoi(4096.0 * $cos(3.14159265358979 * j * (2 * n + 1) / 16.0)));
              im = 16'($urandom_range(0, 2 * 511) - 511);
            end
            PageRandom: begin
              re = 16'($urandom_range(0, 2 * 8191) - 8191);
              im = 16'($urandom_range(0, 2 * 8191) - 8191);
            end
            default: begin
              re = 16'((n - 16) * (j + 1) * 64 + 2048);
              im = 16'((j * 37 + n * 11) % 512 - 256);
            end
          endcase
          start_pages[page][n][StartWordW*j+:StartWordW] = {im, re};
        end
      end
    endtask

    // drive one block's columns once the store is free, and queue the model's result
    task automatic run_block(cfi_ecf_cfg_t cfg, data_kind_e data, int data_rank, bit timed, int pixels);
      block_t b;
      int warm_zero;
      bit warm_flag;
      b = new();
      b.id = block_count++;
      b.cfg = cfg;
      b.data = data;
      b.data_rank = data_rank;
      b.timed = timed;
      b.start_cycle = -1;
      make_c(b, pixels);
      if (timed) begin
        while (expected.size() > 0) @(negedge clk_i);
      end
      while (!store_free_o) @(negedge clk_i);
      warm_zero = model.warm_zero_count;
      warm_flag = model.warm_valid;
      model.solve_block(cfg, b.c_re, b.c_im, b.trace, start_pages[cfg.start_page], enable_i);
      if (model.started_warm) warm_starts++;
      if (model.started_warm && warm_zero > 0) warm_zero_starts++;
      if (cfg.start_mode == StartWarm && warm_flag && !model.started_warm) warm_refused++;
      if (model.status.zero_columns != 0) zeroed_blocks++;
      b.basis_rows = model.basis_rows;
      b.rank = model.rank;
      b.status = model.status;
      b.ritz = model.ritz;
      b.started_warm = model.started_warm;
      b.h_re = model.h_re;
      b.h_im = model.h_im;
      b.zero = model.zero;
      drive_block(b);
    endtask

    // hand one block's columns to the solver and queue what it must publish
    task automatic drive_block(block_t b);
      expected.push_back(b);
      for (int m = 0; m < int'(b.cfg.frames); m++) begin
        col_write_i <= 1'b1;
        col_index_i <= FrameIdxW'(m);
        col_last_i  <= m == int'(b.cfg.frames) - 1;
        col_trace_i <= TraceW'(b.trace);
        col_cfg_i   <= b.cfg;
        for (int n = 0; n < FramesMax; n++) begin
          col_data_i[n].re <= n <= m ? CorrW'(b.c_re[n][m]) : CorrW'($urandom());
          col_data_i[n].im <= n < m ? CorrW'(b.c_im[n][m]) : (n == m ? '0 : CorrW'($urandom()));
        end
        @(negedge clk_i);
      end
      last_write_cycle = cycle;
      b.start_cycle = cycle;
      if (b.timed) begin
        hold_expected = hold_cycles(int'(b.cfg.frames), int'(b.cfg.vectors), int'(b.cfg.iters));
        hold_watch = 1;
      end
      col_write_i <= 1'b0;
      col_last_i  <= 1'b0;
      col_data_i  <= 'x;
      col_trace_i <= 'x;
      col_cfg_i   <= 'x;
    endtask

    // one block of the vector file, 0 at the end of the file
    function automatic bit read_block(int fd, ref block_t b);
      string line;
      string key;
      int fields;
      int n;
      int m;
      longint re;
      longint im;
      int value[16];
      longint trace;
      logic [StartRowW-1:0] start_row;
      logic [BasisRowW-1:0] basis_row;
      int ritz[8];
      int zero_mask;
      b = null;
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        fields = $sscanf(line, "%s", key);
        if (fields != 1) continue;
        if (key == "block") begin
          b = new();
          foreach (b.c_re[r, c]) begin
            b.c_re[r][c] = 0;
            b.c_im[r][c] = 0;
          end
          foreach (b.h_re[r, c]) begin
            b.h_re[r][c] = 0;
            b.h_im[r][c] = 0;
          end
          fields = $sscanf(line, "block %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h", value[0], value[1],
                           value[2], value[3], value[4], value[5], value[6], value[7], value[8], value[9],
                           value[10], value[11], value[12], value[13], value[14], value[15], trace);
          if (fields != 17) $fatal(1, "vector file: bad block line: %s", line);
          b.id = value[0];
          b.cfg = CfgReset;
          b.cfg.frames = FramesW'(value[1]);
          b.cfg.vectors = VectorsW'(value[2]);
          b.cfg.iters = ItersW'(value[3]);
          b.cfg.rank_mode = value[4] != 0 ? RankAdaptive : RankFixed;
          b.cfg.rank = RankW'(value[5]);
          b.cfg.rank_min = RankW'(value[6]);
          b.cfg.rank_max = RankW'(value[7]);
          b.cfg.tau = TauW'(value[8]);
          b.cfg.start_mode = value[9] != 0 ? StartWarm : StartLoaded;
          b.cfg.start_page = value[10][0];
          b.cfg.pixels = PixelsW'(value[11]);
          b.timed = value[12] != 0;
          b.enable_low = value[13] != 0;
          b.abort = value[14] != 0;
          b.stall = value[15] != 0;
          b.trace = trace;
          b.start_cycle = -1;
        end else if (b == null) begin
          $fatal(1, "vector file: %s before a block line", key);
        end else if (key == "start") begin
          if ($sscanf(line, "start %d %h", n, start_row) != 2) $fatal(1, "vector file: bad line: %s", line);
          b.start_rows[n] = start_row;
        end else if (key == "c") begin
          if ($sscanf(line, "c %d %d %d %d", n, m, re, im) != 4) $fatal(1, "vector file: bad line: %s", line);
          b.c_re[n][m] = re;
          b.c_im[n][m] = im;
        end else if (key == "h") begin
          if ($sscanf(line, "h %d %d %d %d", n, m, re, im) != 4) $fatal(1, "vector file: bad line: %s", line);
          b.h_re[n][m] = re;
          b.h_im[n][m] = im;
        end else if (key == "zero") begin
          if ($sscanf(line, "zero %h", zero_mask) != 1) $fatal(1, "vector file: bad line: %s", line);
          for (int j = 0; j < 8; j++) b.zero[j] = zero_mask[j];
        end else if (key == "result") begin
          if ($sscanf(line, "result %d %d %d %d", value[0], value[1], value[2], value[3]) != 4) begin
            $fatal(1, "vector file: bad line: %s", line);
          end
          b.rank = value[0];
          b.status.rank = RankW'(value[0]);
          b.status.zero_columns = VectorsW'(value[1]);
          b.status.exponent = ExpW'(value[2]);
          b.started_warm = value[3] != 0;
        end else if (key == "ritz") begin
          if ($sscanf(line, "ritz %d %d %d %d %d %d %d %d", ritz[0], ritz[1], ritz[2], ritz[3], ritz[4], ritz[5],
                      ritz[6], ritz[7]) != 8) begin
            $fatal(1, "vector file: bad line: %s", line);
          end
          for (int j = 0; j < 8; j++) b.ritz[j] = RitzW'(ritz[j]);
        end else if (key == "basis") begin
          if ($sscanf(line, "basis %d %h", n, basis_row) != 2) $fatal(1, "vector file: bad line: %s", line);
          b.basis_rows[n] = basis_row;
        end else if (key == "end") begin
          return 1;
        end else begin
          $fatal(1, "vector file: unknown line: %s", line);
        end
      end
      if (b != null) $fatal(1, "vector file ends inside block %0d", b.id);
      return 0;
    endfunction

    // reset the solver between blocks, dropping what it had not published
    task automatic reset_solver();
      rst_ni = 1'b0;
      repeat (3) @(negedge clk_i);
      expected.delete();
      release_page.delete();
      release_time.delete();
      last_publish_cycle = -1;
      rst_ni = 1'b1;
      if (warm_valid_o !== 1'b0 || store_free_o !== 1'b1) begin
        $error("reset left the warm-valid flag at %b and the store free flag at %b", warm_valid_o, store_free_o);
        errors++;
      end
    endtask

    // every block of the vector file in order, with the results of the bit-exact study
    task automatic run_vectors(string path);
      int fd;
      block_t b;
      int prev_zeroed;
      bit aborted;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open the vector file %s", path);
      prev_zeroed = 0;
      aborted = 0;
      while (read_block(fd, b)) begin
        if (b.stall && !grant_random) begin
          drain();
          grant_random = 1;
          ready_random = 1;
          release_delay_max = 3000;
        end
        if (b.timed || b.enable_low || b.abort) drain();
        if (b.enable_low) begin
          enable_i = 1'b0;
          @(negedge clk_i);
          enable_i = 1'b1;
        end
        while (!store_free_o) @(negedge clk_i);
        start_pages[b.cfg.start_page] = b.start_rows;
        if (b.started_warm) warm_starts++;
        if (b.started_warm && prev_zeroed > 0) warm_zero_starts++;
        if (b.cfg.start_mode == StartWarm && !b.started_warm) warm_refused++;
        if (b.status.zero_columns != 0) zeroed_blocks++;
        block_count++;
        drive_block(b);
        if (b.abort) begin
          repeat (300) @(negedge clk_i);
          reset_solver();
          block_count--;
          aborted = 1;
        end else begin
          prev_zeroed = int'(b.status.zero_columns);
        end
      end
      $fclose(fd);
      drain();
      if (warm_valid_o !== 1'b1) begin
        $error("warm-valid flag %b after the last publication, expected 1", warm_valid_o);
        errors++;
      end
      if (!aborted) begin
        $error("no block of the vector file was reset while solved");
        errors++;
      end
    endtask

    function automatic cfi_ecf_cfg_t make_cfg(int n, int k, int i, cfi_ecf_rank_mode_e mode, int rank,
                                              cfi_ecf_start_mode_e start, int page);
      cfi_ecf_cfg_t cfg;
      cfg = CfgReset;
      cfg.frames = FramesW'(n);
      cfg.pixels = PixelsW'(PixelsTest);
      cfg.vectors = VectorsW'(k);
      cfg.iters = ItersW'(i);
      cfg.rank_mode = mode;
      cfg.rank = RankW'(rank);
      cfg.rank_min = RankW'(rank > 0 ? 1 : 0);
      cfg.rank_max = RankW'(k - 2);
      cfg.tau = TauW'($urandom_range(16, 4096));
      cfg.start_mode = start;
      cfg.start_page = page[0];
      return cfg;
    endfunction

    task automatic drain();
      int waited;
      waited = 0;
      while (expected.size() > 0 && waited < WatchdogCycles) begin
        @(negedge clk_i);
        waited++;
      end
      if (expected.size() > 0) begin
        $error("watchdog: %0d blocks never published", expected.size());
        errors++;
        expected.delete();
      end
    endtask

    // random blocks with results from the transaction-level model
    task automatic run_model();
      cfi_ecf_cfg_t cfg;
      int n;
      int k;

      // solve time at the two named configurations, first with a warm-up block of each K for J(K)
      run_block(make_cfg(8, 2, 1, RankFixed, 0, StartLoaded, 0), DataRandom, 0, 0, PixelsTest);
      drain();
      run_block(make_cfg(8, 2, 1, RankFixed, 0, StartLoaded, 1), DataRandom, 0, 1, PixelsTest);
      drain();
      run_block(make_cfg(32, 8, 1, RankFixed, 6, StartLoaded, 0), DataRandom, 0, 0, PixelsTest);
      drain();
      run_block(make_cfg(32, 8, 8, RankFixed, 6, StartLoaded, 0), DataRandom, 0, 1, PixelsTest);
      drain();

      // limits of N and K, fixed and adaptive rank, full scale
      run_block(make_cfg(8, 6, 4, RankAdaptive, 2, StartLoaded, 1), DataRandom, 0, 0, 64);
      run_block(make_cfg(32, 2, 16, RankFixed, 0, StartLoaded, 0), DataFullScale, 0, 0, 512);
      run_block(make_cfg(8, 6, 16, RankFixed, 4, StartLoaded, 0), DataFullScale, 0, 0, 2048);
      run_block(make_cfg(32, 8, 3, RankAdaptive, 3, StartLoaded, 1), DataRandom, 0, 0, 512);
      drain();

      // rank-deficient, all-zero and one-sample blocks in both rank modes
      run_block(make_cfg(16, 8, 4, RankFixed, 3, StartLoaded, 0), DataRank, 3, 0, 200);
      run_block(make_cfg(16, 8, 4, RankAdaptive, 3, StartLoaded, 0), DataRank, 1, 0, 200);
      run_block(make_cfg(24, 5, 2, RankFixed, 2, StartLoaded, 1), DataZero, 0, 0, 64);
      run_block(make_cfg(24, 5, 2, RankAdaptive, 2, StartLoaded, 1), DataZero, 0, 0, 64);
      run_block(make_cfg(12, 4, 3, RankFixed, 1, StartLoaded, 0), DataSingle, 0, 0, 64);
      run_block(make_cfg(12, 4, 3, RankAdaptive, 1, StartLoaded, 0), DataSingle, 0, 0, 64);
      drain();

      // start vectors spanning fewer directions than K lose the rest to the floor
      fill_page(1, PageDependent);
      run_block(make_cfg(32, 8, 2, RankAdaptive, 2, StartLoaded, 1), DataRandom, 0, 0, 128);
      drain();
      fill_page(1, PageRandom);

      // warm start, then a change of N, then a warm result with zeroed columns
      run_block(make_cfg(16, 6, 2, RankFixed, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      run_block(make_cfg(16, 6, 2, RankFixed, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      run_block(make_cfg(16, 6, 2, RankFixed, 2, StartWarm, 1), DataRandom, 0, 0, 128);
      run_block(make_cfg(20, 6, 2, RankFixed, 2, StartWarm, 1), DataRandom, 0, 0, 128);
      run_block(make_cfg(20, 6, 2, RankFixed, 2, StartWarm, 1), DataRandom, 0, 0, 128);
      run_block(make_cfg(20, 6, 3, RankAdaptive, 2, StartWarm, 0), DataRank, 2, 0, 128);
      run_block(make_cfg(20, 6, 3, RankAdaptive, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      drain();

      // enable cleared between blocks clears the warm-valid flag
      enable_i = 1'b0;
      @(negedge clk_i);
      enable_i = 1'b1;
      model.clear_warm();
      run_block(make_cfg(20, 6, 3, RankAdaptive, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      drain();
      if (warm_valid_o !== model.warm_valid) begin
        $error("warm-valid flag %b, expected %b", warm_valid_o, model.warm_valid);
        errors++;
      end

      // reset in the middle of a warm solve; the next warm-mode block starts from its page
      run_block(make_cfg(20, 6, 3, RankAdaptive, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      repeat (300) @(negedge clk_i);
      reset_solver();
      model.reset();
      block_count--;
      run_block(make_cfg(20, 6, 3, RankAdaptive, 2, StartWarm, 0), DataRandom, 0, 0, 128);
      drain();

      // random legal blocks back to back, with grant, ready and page stalls
      grant_random = 1;
      ready_random = 1;
      release_delay_max = 3000;
      for (int b = 0; b < 12; b++) begin
        data_kind_e data;
        n = $urandom_range(8, 32);
        k = $urandom_range(2, (n - 2 < 8) ? n - 2 : 8);
        cfg = make_cfg(n, k, $urandom_range(1, 6), $urandom_range(0, 1) ? RankAdaptive : RankFixed,
                       $urandom_range(0, k - 2), $urandom_range(0, 2) != 0 ? StartWarm : StartLoaded,
                       $urandom_range(0, 1));
        unique case ($urandom_range(0, 5))
          0: data = DataRank;
          1: data = DataFullScale;
          2: data = DataSingle;
          default: data = DataRandom;
        endcase
        run_block(cfg, data, $urandom_range(1, k), 0, $urandom_range(64, 300));
      end
      drain();
      repeat (50) @(negedge clk_i);
    endtask

  endclass

  bench_steps bench = new();

  string vector_path;

  initial begin
    errors = 0;
    checked = 0;
    warm_starts = 0;
    warm_zero_starts = 0;
    warm_refused = 0;
    zeroed_blocks = 0;
    cycle = 0;
    block_count = 0;
    hold_watch = 0;
    last_publish_cycle = -1;
    rate_checks = 0;
    foreach (jacobi_cycles[j]) jacobi_cycles[j] = -1;
    model = new();
    grant_random = 0;
    ready_random = 0;
    release_delay_max = 0;
    rst_ni = 1'b0;
    enable_i = 1'b1;
    col_write_i = 1'b0;
    col_last_i = 1'b0;
    col_index_i = '0;
    col_data_i = 'x;
    col_trace_i = 'x;
    col_cfg_i = 'x;
    page_release_i = 1'b0;
    page_release_page_i = 1'b0;
    bench.fill_page(0, PageCosine);
    bench.fill_page(1, PageRandom);
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    if ($test$plusargs("model")) begin
      bench.run_model();
    end else begin
      if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "dv/ecf/tests/cases/solver_vectors.txt";
      bench.run_vectors(vector_path);
    end

    if (hold_watch) begin
      $error("the store hold of a timed block was never seen");
      errors++;
    end
    for (int j = 2; j <= 8; j++) begin
      if (jacobi_cycles[j] >= 0) $display("J(%0d) = %0d cycles", j, jacobi_cycles[j]);
    end
    $display("%0d blocks checked: %0d warm starts, %0d with a zeroed warm vector, %0d warm refused, %0d with zeroed columns",
             checked, warm_starts, warm_zero_starts, warm_refused, zeroed_blocks);
    $display("%0d intervals between queued blocks checked against T", rate_checks);
    if (rate_checks == 0) begin
      $error("no interval between the publications of queued blocks was checked");
      errors++;
    end
    if (warm_starts == 0 || warm_zero_starts == 0 || warm_refused == 0 || zeroed_blocks == 0) begin
      $error("a warm start, a zeroed warm vector, a refused warm start or a zeroed column was not exercised");
      errors++;
    end
    if (errors == 0 && checked == block_count) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d of %0d blocks checked", errors, checked, block_count);
    end
    $finish;
  end

  initial begin
    #(2 * 3_000_000);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
