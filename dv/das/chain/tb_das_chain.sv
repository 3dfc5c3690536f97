module tb_das_chain;

  import cfi_pkg::*;
  import cfi_model_pkg::*;
  import cfi_tb_pkg::*;

  localparam int unsigned DasApbAddrW = cfi_das_pkg::ApbAddrW;
  localparam int unsigned DasTuserInW = cfi_das_pkg::TuserInW;
  localparam int unsigned DasTuserOutW = cfi_das_pkg::TuserOutW;
  localparam int Scatterers = 8;
  localparam real Pi = 3.141592653589793;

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

  initial begin
    clock_if.rst_n = 1'b1;
    #0.5;
    clock_if.rst_n = 1'b0;
  end

  // beamformer ports
  logic das_s_tvalid;
  logic das_s_tready;
  logic [127:0] das_s_tdata;
  logic [DasTuserInW-1:0] das_s_tuser;
  logic das_m_tvalid;
  logic das_m_tready;
  logic [31:0] das_m_tdata;
  logic [DasTuserOutW-1:0] das_m_tuser;
  logic das_m_tlast;
  logic das_psel;
  logic das_penable;
  logic das_pwrite;
  logic [DasApbAddrW-1:0] das_paddr;
  logic [31:0] das_pwdata;
  logic [3:0] das_pstrb;
  logic [2:0] das_pprot;
  logic [31:0] das_prdata;
  logic das_pready;
  logic das_pslverr;
  logic das_irq_done;
  logic das_irq_error;

  cfi_das_top u_das (
      .clk_i          (clk),
      .rst_ni         (clock_if.rst_n),
      .s_axis_tvalid_i(das_s_tvalid),
      .s_axis_tready_o(das_s_tready),
      .s_axis_tdata_i (das_s_tdata),
      .s_axis_tuser_i (das_s_tuser),
      .m_axis_tvalid_o(das_m_tvalid),
      .m_axis_tready_i(das_m_tready),
      .m_axis_tdata_o (das_m_tdata),
      .m_axis_tuser_o (das_m_tuser),
      .m_axis_tlast_o (das_m_tlast),
      .psel_i         (das_psel),
      .penable_i      (das_penable),
      .pwrite_i       (das_pwrite),
      .paddr_i        (das_paddr),
      .pwdata_i       (das_pwdata),
      .pstrb_i        (das_pstrb),
      .pprot_i        (das_pprot),
      .prdata_o       (das_prdata),
      .pready_o       (das_pready),
      .pslverr_o      (das_pslverr),
      .irq_done_o     (das_irq_done),
      .irq_error_o    (das_irq_error)
  );

  // the beamformer's lines go straight into the color-flow block
  cfi_top #(
      .AxiAddrW(TbAxiAddrW),
      .AxiIdW  (4),
      .AxiId   (TbAxiId)
  ) u_cfi (
      .clk_i          (clk),
      .rst_ni         (clock_if.rst_n),
      .s_axis_tvalid_i(das_m_tvalid),
      .s_axis_tready_o(das_m_tready),
      .s_axis_tdata_i (das_m_tdata),
      .s_axis_tuser_i (das_m_tuser),
      .m_axi_awvalid_o(axi_if.awvalid),
      .m_axi_awready_i(axi_if.awready),
      .m_axi_awid_o   (axi_if.awid),
      .m_axi_awaddr_o (axi_if.awaddr),
      .m_axi_awlen_o  (axi_if.awlen),
      .m_axi_awsize_o (axi_if.awsize),
      .m_axi_awburst_o(axi_if.awburst),
      .m_axi_awlock_o (axi_if.awlock),
      .m_axi_awcache_o(axi_if.awcache),
      .m_axi_awprot_o (axi_if.awprot),
      .m_axi_awqos_o  (axi_if.awqos),
      .m_axi_wvalid_o (axi_if.wvalid),
      .m_axi_wready_i (axi_if.wready),
      .m_axi_wdata_o  (axi_if.wdata),
      .m_axi_wstrb_o  (axi_if.wstrb),
      .m_axi_wlast_o  (axi_if.wlast),
      .m_axi_bvalid_i (axi_if.bvalid),
      .m_axi_bready_o (axi_if.bready),
      .m_axi_bid_i    (axi_if.bid),
      .m_axi_bresp_i  (axi_if.bresp),
      .psel_i         (apb_if.psel),
      .penable_i      (apb_if.penable),
      .pwrite_i       (apb_if.pwrite),
      .paddr_i        (apb_if.paddr),
      .pwdata_i       (apb_if.pwdata),
      .pstrb_i        (apb_if.pstrb),
      .pprot_i        (apb_if.pprot),
      .prdata_o       (apb_if.prdata),
      .pready_o       (apb_if.pready),
      .pslverr_o      (apb_if.pslverr),
      .irq_done_o     (apb_if.irq_done),
      .irq_error_o    (apb_if.irq_error)
  );

  cfi_env env;
  cfi_das_model_pkg::cfi_das_model das_model;

  // configuration of the chain
  int channels;
  int samples;
  int lines;
  int depth;
  int ensemble;
  int groups;
  int order;
  int first_line;
  int ready_percent;
  longint das_beats_taken;
  longint das_beats_sent;

  function automatic void error(string text);
    cfi_tb_report::error(text);
  endfunction

  // beamformer register access, one transfer at a time
  semaphore das_apb_lock = new(1);

  task automatic das_access(bit write, int addr, logic [31:0] data, output logic [31:0] rdata, output bit slverr);
    int waited;
    das_apb_lock.get();
    das_psel <= 1'b1;
    das_penable <= 1'b0;
    das_pwrite <= write;
    das_paddr <= DasApbAddrW'(addr);
    das_pwdata <= data;
    das_pstrb <= write ? 4'hF : 4'h0;
    das_pprot <= '0;
    @(posedge clk);
    das_penable <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (das_pready === 1'b1) break;
      waited++;
      if (waited == 16) error($sformatf("beamformer apb: PREADY low for 16 cycles at %04h", addr));
    end
    rdata = das_prdata;
    slverr = das_pslverr;
    das_psel <= 1'b0;
    das_penable <= 1'b0;
    das_pwrite <= 1'b0;
    das_apb_lock.put();
  endtask

  task automatic das_write(int addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    das_access(1'b1, addr, data, rdata, slverr);
  endtask

  // every edge: the beamformer model sees its ports, its expected output feeds the color-flow model
  task automatic monitor();
    forever begin
      bit apb_done;
      bit clear_first;
      bit das_done;
      @(posedge clk);
      env.cycle++;
      env.model.cycle = env.cycle;
      if (clock_if.rst_n !== 1'b1) begin
        if (das_s_tready !== 1'b0 || das_m_tvalid !== 1'b0 || das_pready !== 1'b0)
          error("beamformer TREADY, TVALID or PREADY not low in reset");
        if (apb_if.pready !== 1'b0) error("color-flow PREADY not low in reset");
        das_model.reset();
        das_model.end_edge();
        env.model.reset();
        env.scoreboard.flush();
        continue;
      end

      // beamformer input and registers
      if (das_s_tvalid === 1'b1 && das_s_tready === 1'b1) das_model.beat(das_s_tdata, das_s_tuser);
      das_done = das_psel === 1'b1 && das_penable === 1'b1 && das_pready === 1'b1;
      if (das_done && das_pwrite) begin
        bit expected;
        expected = das_model.write(das_paddr, das_pwdata, das_pstrb);
        if (das_pslverr !== expected)
          error($sformatf("beamformer apb write %04h: PSLVERR %b, expected %b", das_paddr, das_pslverr, expected));
      end else if (das_done) begin
        string why;
        if (!das_model.read_ok(das_paddr, das_prdata, das_pslverr, why))
          error($sformatf("beamformer apb read %04h: %s", das_paddr, why));
      end

      // color-flow register writes that clear go before the beat of their edge
      apb_done = apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1;
      if (apb_done && !apb_if.pwrite) env.check_read(apb_if.paddr, apb_if.prdata, apb_if.pslverr);
      clear_first = apb_done && apb_if.pwrite &&
          (cfi_system_model::is_counter(apb_if.paddr & ~3) || (apb_if.paddr & ~3) == RegIrqStatus);
      env.model.records_observed = env.scoreboard.records_observed;
      if (clear_first) env.apply_write();

      // a beat between the blocks: checked against the beamformer model, whose beat the color-flow model takes
      if ($isunknown(das_m_tvalid) || $isunknown(das_m_tready)) error("TVALID or TREADY between the blocks unknown");
      if (das_m_tvalid === 1'b1 && das_m_tready === 1'b1) begin
        string why;
        cfi_das_model_pkg::cfi_das_model_out_t head;
        bit have_head;
        have_head = das_model.expected.size() > 0;
        if (have_head) head = das_model.expected[0];
        if (!das_model.take(das_m_tdata, das_m_tuser, das_m_tlast, why))
          error($sformatf("beamformer output beat %0d: %s", das_beats_taken, why));
        das_beats_taken++;
        if (have_head) begin
          env.model.beat(head.tuser, head.tdata);
          env.scoreboard.compare();
        end
      end
      if (apb_done && apb_if.pwrite && !clear_first) env.apply_write();
      if (apb_done) env.coverage.sample_access(apb_if.paddr, apb_if.pwrite, apb_if.pslverr);
      env.sample_events();
      env.model.track_pages();
      das_model.end_edge();
    end
  endtask

  // geometry and line table of page 0: a flat array of pitch 1, unsteered lines from depth 10
  function automatic logic [31:0] coord(real samples_value);
    return 32'(longint'($floor(samples_value * 65536.0 + 0.5))) & 32'h0FFF_FFFF;
  endfunction

  function automatic logic [31:0] step(real samples_value);
    return 32'(longint'($floor(samples_value * 268435456.0 + 0.5)));
  endfunction

  function automatic logic [31:0] cycles(real value);
    real wrapped;
    wrapped = value - $floor(value);
    return 32'(longint'($floor(wrapped * 4294967296.0)) & 64'hFFFF_FFFF);
  endfunction

  localparam real Rho = 0.25;
  localparam real DepthStart = 10.0;
  localparam real DepthStep = 1.5;

  function automatic real element_x(int channel);
    return real'(channel) - real'(channels - 1) / 2.0;
  endfunction

  function automatic real line_x(int line);
    return 2.0 * (real'(line) - real'(lines - 1) / 2.0);
  endfunction

  task automatic program_das();
    for (int c = 0; c < cfi_das_pkg::ChannelsMax; c++) begin
      int base;
      base = cfi_das_pkg::RegPositionBase + c * cfi_das_pkg::RegPositionStride;
      das_write(base, coord(element_x(c)));
      das_write(base + 4, coord(0.0));
      das_write(base + 8, coord(element_x(c)));
    end
    for (int i = 0; i < cfi_das_pkg::WindowEntries; i++)
      das_write(cfi_das_pkg::RegWindowBase + 4 * i, 32'(longint'(65536.0 * 0.5 * (1.0 + $cos(Pi * real'(i) / 32.0)) + 0.5)));
    das_write(cfi_das_pkg::RegLinePage, 0);
    for (int m = 0; m < lines; m++) begin
      logic [31:0] words[cfi_das_pkg::LineFields];
      words[cfi_das_pkg::FieldX0] = coord(line_x(m));
      words[cfi_das_pkg::FieldZ0] = coord(DepthStart);
      words[cfi_das_pkg::FieldT0] = coord(DepthStart);
      words[cfi_das_pkg::FieldPsi0] = cycles(2.0 * Rho * DepthStart);
      words[cfi_das_pkg::FieldA0] = coord(line_x(m));
      words[cfi_das_pkg::FieldR0] = coord(DepthStart);
      words[cfi_das_pkg::FieldSx] = step(0.0);
      words[cfi_das_pkg::FieldSz] = step(DepthStep);
      words[cfi_das_pkg::FieldTs] = step(DepthStep);
      words[cfi_das_pkg::FieldPsiStep] = cycles(2.0 * Rho * DepthStep);
      words[cfi_das_pkg::FieldAs] = step(0.0);
      words[cfi_das_pkg::FieldRs] = step(DepthStep);
      for (int f = 0; f < cfi_das_pkg::LineFields; f++)
        das_write(cfi_das_pkg::RegLineBase + (first_line + m) * cfi_das_pkg::RegLineStride + 4 * f, words[f]);
    end
    das_write(cfi_das_pkg::RegChannels, channels);
    das_write(cfi_das_pkg::RegSamples, samples);
    das_write(cfi_das_pkg::RegLines, lines);
    das_write(cfi_das_pkg::RegDepth, depth);
    das_write(cfi_das_pkg::RegRho, 32'(longint'(Rho * 268435456.0)));
    das_write(cfi_das_pkg::RegAlpha, 32'h2000);
    das_write(cfi_das_pkg::RegHalfWidth, 32'h0001_0000);
    das_write(cfi_das_pkg::RegShift, 6);
    das_write(cfi_das_pkg::RegPage, 0);
    das_write(cfi_das_pkg::RegMaskLo, 32'hFFFF_FFFF);
    das_write(cfi_das_pkg::RegMaskHi, 32'hFFFF_FFFF);
    das_write(cfi_das_pkg::RegIrqEnable, 32'h3F);
    das_write(cfi_das_pkg::RegControl, 32'h2);
    das_write(cfi_das_pkg::RegControl, 32'h1);
  endtask

  // Echoes of moving and still scatterers through a Gaussian pulse, demodulated to baseband. A plane wave is
  // sent, so the echo of a scatterer at (x, z) reaches channel c after z + its distance to the element.
  real scatter_x[Scatterers];
  real scatter_z[Scatterers];
  real scatter_amplitude[Scatterers];
  real scatter_speed[Scatterers];

  function automatic void place_scatterers();
    for (int p = 0; p < Scatterers; p++) begin
      scatter_x[p] = (real'($urandom_range(1000)) / 1000.0 - 0.5) * real'(channels);
      scatter_z[p] = DepthStart + 2.0 + real'($urandom_range(1000)) / 1000.0 * (real'(depth) * DepthStep - 6.0);
      scatter_amplitude[p] = 1500.0 + real'($urandom_range(3000));
      scatter_speed[p] = p % 2 ? 0.0 : 0.02 + 0.1 * real'($urandom_range(1000)) / 1000.0;
    end
  endfunction

  function automatic logic [15:0] clamp(real value);
    if (value > 32767.0) return 16'h7FFF;
    if (value < -32768.0) return 16'h8000;
    return 16'($rtoi(value));
  endfunction

  function automatic logic [31:0] channel_sample(int firing, int channel, int n);
    real sample_i;
    real sample_q;
    sample_i = real'($urandom_range(200)) - 100.0;
    sample_q = real'($urandom_range(200)) - 100.0;
    for (int p = 0; p < Scatterers; p++) begin
      real z;
      real delay;
      real envelope;
      real phase;
      z = scatter_z[p] + scatter_speed[p] * real'(firing);
      delay = z + $sqrt((scatter_x[p] - element_x(channel)) ** 2 + z * z);
      envelope = scatter_amplitude[p] * $exp(-((real'(n) - delay) ** 2) / 8.0);
      phase = -2.0 * Pi * Rho * delay;
      sample_i += envelope * $cos(phase);
      sample_q += envelope * $sin(phase);
    end
    return {clamp(sample_q), clamp(sample_i)};
  endfunction

  task automatic send_firing(int firing, bit group);
    for (int n = 0; n < samples; n++)
      for (int quad = 0; quad < channels / 4; quad++) begin
        logic [127:0] data;
        for (int j = 0; j < 4; j++) data[32*j+:32] = channel_sample(firing, 4 * quad + j, n);
        while (ready_percent < 100 && $urandom_range(99) >= ready_percent) begin
          das_s_tvalid <= 1'b0;
          @(posedge clk);
        end
        das_s_tvalid <= 1'b1;
        das_s_tdata <= data;
        das_s_tuser <= (n == 0 && quad == 0) ? {9'(first_line), group, 1'b1} : '0;
        @(posedge clk);
        while (das_s_tready !== 1'b1) @(posedge clk);
        das_beats_sent++;
      end
    das_s_tvalid <= 1'b0;
    das_s_tuser <= '0;
  endtask

  initial begin
    cfi_cfg_t cfg;
    longint start;
    das_s_tvalid = 1'b0;
    das_s_tdata = '0;
    das_s_tuser = '0;
    das_psel = 1'b0;
    das_penable = 1'b0;
    das_pwrite = 1'b0;
    das_paddr = '0;
    das_pwdata = '0;
    das_pstrb = '0;
    das_pprot = '0;
    if (!$value$plusargs("channels=%d", channels)) channels = 36;
    if (!$value$plusargs("samples=%d", samples)) samples = 128;
    if (!$value$plusargs("lines=%d", lines)) lines = 4;
    if (!$value$plusargs("depth=%d", depth)) depth = 32;
    if (!$value$plusargs("ensemble=%d", ensemble)) ensemble = 4;
    if (!$value$plusargs("groups=%d", groups)) groups = 2;
    if (!$value$plusargs("order=%d", order)) order = 1;
    if (!$value$plusargs("first_line=%d", first_line)) first_line = 100;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 90;
    $display("chain: C=%0d N_in=%0d M=%0d N_out=%0d, E=%0d order=%0d, %0d groups", channels, samples, lines, depth,
             ensemble, order, groups);

    das_model = new();
    env = new(clock_if, axis_if, apb_if, axi_if, TbAxiId);
    env.test_name = "chain";
    void'($value$plusargs("w_ready=%d", env.memory.w_ready_percent));
    env.apb.idle();
    fork
      monitor();
      env.memory.run();
      env.watchdog();
    join_none
    #1;
    env.reset_dut();

    // both blocks configured, the color-flow block for one frame of all groups
    program_das();
    cfg = cfi_tb_cfg::fixed(ensemble, order, depth, lines, groups);
    env.setup(cfg);
    place_scatterers();

    for (int group = 0; group < groups; group++)
      for (int firing = 0; firing < ensemble; firing++) send_firing(group * ensemble + firing, firing == 0);

    // every beamformed beat through, then the color-flow records
    start = env.cycle;
    while (das_model.outputs_pending() > 0 && env.cycle - start < 200000) @(posedge clk);
    if (das_model.outputs_pending() > 0)
      error($sformatf("%0d beamformer output beats never taken", das_model.outputs_pending()));
    if (das_model.firings_complete != groups * ensemble || das_model.firings_dropped != 0)
      error($sformatf("beamformer model: %0d firings complete and %0d dropped, %0d sent", das_model.firings_complete,
                      das_model.firings_dropped, groups * ensemble));
    if (das_beats_taken != longint'(groups * ensemble * lines * depth))
      error($sformatf("%0d beats between the blocks, %0d expected", das_beats_taken, groups * ensemble * lines * depth));
    $display("chain: %0d input beats, %0d beamformed beats checked and passed on", das_beats_sent, das_beats_taken);
    begin
      logic [31:0] done_count;
      bit slverr;
      repeat (16) @(posedge clk);
      das_access(1'b0, cfi_das_pkg::RegFiringsDone, '0, done_count, slverr);
      if (done_count != 32'(groups * ensemble)) error($sformatf("beamformer FIRINGS_DONE %0d", done_count));
    end
    env.wait_drained();
    if (env.scoreboard.records_matched != longint'(groups * lines * depth))
      error($sformatf("%0d color-flow records matched, %0d expected", env.scoreboard.records_matched,
                      groups * lines * depth));
    env.check_registers();
    env.scoreboard.report_leftovers();
    env.conclude();
  end

endmodule
