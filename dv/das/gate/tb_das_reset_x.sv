module tb_das_reset_x;

  // real delays, none below the 10 ps precision that the cell models set
  localparam realtime HalfPeriod = 1.389ns;
  localparam realtime SettleTime = 50ps;
  localparam realtime ResetSkew = 200ps;
  localparam realtime PowerUpTime = 10ns;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned WatchCycles = 32;
  localparam int unsigned EventCycles = 12;
  localparam int unsigned MaxWaits = 8;
  localparam int unsigned TimeoutCycles = 3000;

  localparam int unsigned AddrW = 16;
  localparam int unsigned DataW = 32;
  localparam int unsigned TuserInW = 11;
  localparam int unsigned TuserOutW = 2;

  typedef struct {
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] value;
    string name;
  } reg_value_t;

  // register map offsets
  localparam logic [AddrW-1:0] ControlAddr = 'h0004;
  localparam logic [AddrW-1:0] StatusAddr = 'h0008;
  localparam logic [AddrW-1:0] IrqStatusAddr = 'h000C;
  localparam logic [AddrW-1:0] IrqEnableAddr = 'h0010;
  localparam logic [AddrW-1:0] ChannelsAddr = 'h0020;
  localparam logic [AddrW-1:0] LinesAddr = 'h0028;
  localparam logic [AddrW-1:0] MaskLoAddr = 'h0044;
  localparam logic [AddrW-1:0] StrayBeatsAddr = 'h0058;
  localparam logic [AddrW-1:0] UnmappedAddr = 'h0014;

  // reset values of the register map, the stray beat counter apart
  localparam logic [DataW-1:0] IdValue = 32'hDA50_0001;
  reg_value_t reset_values[] = '{
      '{'h0000, IdValue, "ID"},
      '{'h0004, 32'h0000_0000, "CONTROL"},
      '{'h0008, 32'h0000_0000, "STATUS"},
      '{'h000C, 32'h0000_0000, "IRQ_STATUS"},
      '{'h0010, 32'h0000_0000, "IRQ_ENABLE"},
      '{'h0020, 32'h0000_0040, "CHANNELS"},
      '{'h0024, 32'h0000_0800, "SAMPLES"},
      '{'h0028, 32'h0000_0010, "LINES"},
      '{'h002C, 32'h0000_0400, "DEPTH"},
      '{'h0030, 32'h1000_0000, "RHO"},
      '{'h0034, 32'h0000_2000, "ALPHA"},
      '{'h0038, 32'h0001_0000, "HALF_WIDTH"},
      '{'h003C, 32'h0000_0006, "SHIFT"},
      '{'h0040, 32'h0000_0000, "PAGE"},
      '{'h0044, 32'hFFFF_FFFF, "MASK_LO"},
      '{'h0048, 32'hFFFF_FFFF, "MASK_HI"},
      '{'h0050, 32'h0000_0000, "FIRINGS_DONE"},
      '{'h0054, 32'h0000_0000, "FIRINGS_DROPPED"},
      '{'h005C, 32'h0000_0000, "SATURATED"},
      '{'h0060, 32'h0000_0000, "LINE_PAGE"}
  };

  // values written before the second reset and across it
  localparam logic [DataW-1:0] IrqEnableAll = 32'h0000_003F;
  localparam logic [DataW-1:0] IrqConfigBit = 32'h0000_0010;
  localparam logic [DataW-1:0] IllegalChannels = 32'd5;
  localparam logic [DataW-1:0] DefaultChannels = 32'd64;
  localparam logic [DataW-1:0] CommitRequest = 32'h0000_0002;
  localparam logic [DataW-1:0] EnableOnly = 32'h0000_0001;
  localparam logic [DataW-1:0] FiringOpenStatus = 32'h0000_002D;
  localparam logic [DataW-1:0] MaskWriteData = 32'h1234_5678;
  localparam logic [3:0] MaskWriteStrobes = 4'b0101;
  localparam logic [DataW-1:0] MaskAfterWrite = 32'hFF34_FF78;
  localparam logic [DataW-1:0] HeldLines = 32'd3;
  localparam logic [TuserInW-1:0] FiringStart = 11'h001;

  logic clk;
  logic rst_n;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic [TuserInW-1:0] s_axis_tuser;

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [TuserOutW-1:0] m_axis_tuser;
  logic m_axis_tlast;

  logic psel;
  logic penable;
  logic pwrite;
  logic [AddrW-1:0] paddr;
  logic [DataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [DataW-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq_done;
  logic irq_error;

  int unsigned errors;
  int unsigned cycles;
  int unsigned beats_taken;
  int unsigned outputs_taken;
  int unsigned checked_cycles;
  bit watching;
  bit clock_on;

  cfi_das_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_done_o     (irq_done),
      .irq_error_o    (irq_error)
  );

  // The clock starts only once the reset is asserted, because the design's own assertions take an unknown
  // state clocked out of reset as a fault.
  initial begin
    clk = 1'b0;
    wait (clock_on);
    forever #HalfPeriod clk = ~clk;
  end

  // cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= TimeoutCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $error("watchdog");
      $fatal(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check_bit(string name, logic value, logic expected, string phase);
    if ($isunknown(value)) fail($sformatf("%s: %s is %b", phase, name, value));
    else if (value !== expected) fail($sformatf("%s: %s is %b, expected %b", phase, name, value, expected));
  endfunction

  // control outputs against the values that the interface specification gives them
  function automatic void check_controls(string phase, logic ready, logic error_irq = 1'b0);
    check_bit("s_axis_tready_o", s_axis_tready, ready, phase);
    check_bit("m_axis_tvalid_o", m_axis_tvalid, 1'b0, phase);
    check_bit("pready_o", pready, ready, phase);
    check_bit("pslverr_o", pslverr, 1'b0, phase);
    check_bit("irq_done_o", irq_done, 1'b0, phase);
    check_bit("irq_error_o", irq_error, error_irq, phase);
  endfunction

  // values as each edge samples them, which a netlist's flops may change within the same time step
  clocking sample @(posedge clk);
    input rst_n, s_axis_tvalid, s_axis_tready, m_axis_tvalid, m_axis_tready, psel, penable, prdata, pready,
        pslverr, irq_done, irq_error;
  endclocking

  function automatic string controls_text(logic [5:0] controls);
    return $sformatf("tready, tvalid, pready, pslverr, irq_done, irq_error %b", controls);
  endfunction

  // Every edge from the first reset on: the controls low in reset and known out of it, PSLVERR low outside
  // access phases, and handshakes counted. No firing completes in this bench, so nothing may be output.
  always @(sample) begin
    logic [5:0] controls;
    controls = {
      sample.s_axis_tready, sample.m_axis_tvalid, sample.pready, sample.pslverr, sample.irq_done, sample.irq_error
    };
    if (watching) begin
      checked_cycles++;
      if (!sample.rst_n) begin
        if (controls !== '0) fail($sformatf("edge in reset: %s", controls_text(controls)));
      end else begin
        if ($isunknown(controls)) fail($sformatf("edge out of reset: %s", controls_text(controls)));
        if (!(sample.psel && sample.penable) && sample.pslverr !== 1'b0)
          fail($sformatf("PSLVERR %b outside an access phase", sample.pslverr));
        if (sample.m_axis_tvalid !== 1'b0)
          fail($sformatf("m_axis_tvalid_o %b with no firing complete", sample.m_axis_tvalid));
      end
      if (sample.s_axis_tvalid && sample.s_axis_tready === 1'b1) beats_taken++;
      if (sample.m_axis_tvalid === 1'b1 && sample.m_axis_tready) outputs_taken++;
    end
  end

  task automatic apb_setup(input logic write, input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                           input logic [3:0] strobes);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = data;
    pstrb  = strobes;
  endtask

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
  endtask

  // Access phase from the current negative edge: counts the edges with PREADY low until one with it high
  task automatic apb_complete(output int unsigned waits, output logic [DataW-1:0] data, output logic error);
    penable = 1'b1;
    waits   = 0;
    @(sample);
    while (sample.pready !== 1'b1 && waits < MaxWaits) begin
      waits++;
      @(sample);
    end
    data  = sample.prdata;
    error = sample.pslverr;
    @(negedge clk);
    apb_idle();
    #SettleTime;
  endtask

  task automatic apb_access(input logic write, input logic [AddrW-1:0] addr, input logic [DataW-1:0] wdata,
                            input logic [3:0] strobes, input logic [DataW-1:0] expected, input logic error_expected,
                            input string name);
    int unsigned waits;
    logic [DataW-1:0] data;
    logic error;
    @(negedge clk);
    apb_setup(write, addr, wdata, strobes);
    @(negedge clk);
    apb_complete(waits, data, error);
    if (waits != 0) fail($sformatf("%s: %0d wait states", name, waits));
    if ($isunknown(error)) fail($sformatf("%s: PSLVERR %b", name, error));
    else if (error !== error_expected) fail($sformatf("%s: PSLVERR %b, expected %b", name, error, error_expected));
    if (!write) begin
      if ($isunknown(data)) fail($sformatf("%s: data %h", name, data));
      else if (data !== expected) fail($sformatf("%s: data %h, expected %h", name, data, expected));
    end
  endtask

  task automatic apb_read(input logic [AddrW-1:0] addr, input logic [DataW-1:0] expected, input string name,
                          input logic error_expected = 1'b0);
    apb_access(1'b0, addr, '0, '0, expected, error_expected, {"read of ", name});
  endtask

  task automatic apb_write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data, input string name,
                           input logic error_expected = 1'b0, input logic [3:0] strobes = 4'hF);
    apb_access(1'b1, addr, data, strobes, '0, error_expected, {"write of ", name});
  endtask

  task automatic read_reset_values(string phase, logic [AddrW-1:0] skip = '1);
    foreach (reset_values[i]) begin
      if (reset_values[i].addr != skip)
        apb_read(reset_values[i].addr, reset_values[i].value, {reset_values[i].name, " ", phase});
    end
  endtask

  task automatic offer_beat(logic [TuserInW-1:0] tuser);
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = tuser;
    s_axis_tdata  = {4{32'h0003_0001}};
  endtask

  task automatic withdraw_beat();
    s_axis_tvalid = 1'b0;
    s_axis_tuser  = '0;
    s_axis_tdata  = '0;
  endtask

  // Releases the reset between two edges, with an APB transfer held in its access phase since the reset.
  // It must see one wait state, the first edge at which the reset is high, and then complete.
  task automatic release_with_held_access(string name);
    int unsigned waits;
    logic error;
    rst_n = 1'b1;
    #SettleTime;
    check_controls({name, ", reset released"}, 1'b0);
    @(sample);
    waits = 0;
    while (sample.pready !== 1'b1 && waits < MaxWaits) begin
      waits++;
      @(sample);
    end
    error = sample.pslverr;
    @(negedge clk);
    apb_idle();
    if (waits != 1) fail($sformatf("%s: %0d wait states after the release, 1 expected", name, waits));
    if (error !== 1'b0) fail($sformatf("%s: PSLVERR %b", name, error));
  endtask

  initial begin
    int unsigned waits;
    int unsigned beats_before;
    logic [DataW-1:0] data;
    logic error;

    errors         = 0;
    cycles         = 0;
    beats_taken    = 0;
    outputs_taken  = 0;
    checked_cycles = 0;
    watching       = 1'b0;
    clock_on       = 1'b0;

    // idle inputs, reset not yet asserted
    rst_n          = 1'b1;
    withdraw_beat();
    m_axis_tready = 1'b1;
    apb_idle();
    pprot = '0;

    // first reset, from an unknown state
    #PowerUpTime;
    rst_n = 1'b0;
    #SettleTime;
    check_controls("first reset asserted", 1'b0);
    watching = 1'b1;
    clock_on = 1'b1;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in the first reset", 1'b0);
    end

    // Release between edges with a beat offered and an ID read in its setup phase. The first edge with the
    // reset high raises TREADY and PREADY, so the read completes on the next edge without a wait state and
    // the beat is taken there as a stray beat.
    rst_n = 1'b1;
    offer_beat('0);
    apb_setup(1'b0, reset_values[0].addr, '0, '0);
    #SettleTime;
    check_controls("first reset released", 1'b0);
    @(sample);
    if (sample.s_axis_tready !== 1'b0 || sample.pready !== 1'b0)
      fail($sformatf("edge ending the reset: TREADY %b, PREADY %b", sample.s_axis_tready, sample.pready));
    @(negedge clk);
    check_controls("first edge after the first reset", 1'b1);
    apb_complete(waits, data, error);
    if (waits != 0) fail($sformatf("read in the first cycle after reset: %0d wait states", waits));
    if (error !== 1'b0) fail($sformatf("read in the first cycle after reset: PSLVERR %b", error));
    if (data !== IdValue) fail($sformatf("read in the first cycle after reset: ID %h, expected %h", data, IdValue));
    withdraw_beat();
    if (beats_taken != 1)
      fail($sformatf("%0d beats taken of the one offered in the first cycle after reset", beats_taken));

    repeat (SettleCycles) @(negedge clk);
    repeat (WatchCycles) begin
      check_controls("after the first reset", 1'b1);
      @(negedge clk);
    end

    // register reset values, the stray beat and an error response
    read_reset_values("after the first reset");
    repeat (EventCycles) @(negedge clk);
    apb_read(StrayBeatsAddr, 32'd1, "STRAY_BEATS after the beat in the first cycle");
    apb_read(UnmappedAddr, '0, "an unmapped address", 1'b1);
    check_controls("after the reads", 1'b1);

    // Away from the reset values: a refused commit raises irq_error_o, and a firing start opens a firing
    apb_write(IrqEnableAddr, IrqEnableAll, "IRQ_ENABLE");
    apb_write(ChannelsAddr, IllegalChannels, "CHANNELS, illegal");
    apb_write(ControlAddr, CommitRequest, "CONTROL, refused commit", 1'b1);
    apb_write(ChannelsAddr, DefaultChannels, "CHANNELS");
    apb_write(ControlAddr, EnableOnly, "CONTROL, enable");
    beats_before = beats_taken;
    @(negedge clk);
    offer_beat(FiringStart);
    @(negedge clk);
    withdraw_beat();
    if (beats_taken != beats_before + 1) fail("firing start not taken while the block is enabled");
    repeat (EventCycles) @(negedge clk);
    check_controls("before the second reset", 1'b1, 1'b1);
    apb_read(IrqStatusAddr, IrqConfigBit, "IRQ_STATUS before the second reset");
    apb_read(StatusAddr, FiringOpenStatus, "STATUS before the second reset");

    // Second reset: the interrupt falls with it, and a masked write whose setup phase falls in the reset is
    // held across the release
    @(negedge clk);
    rst_n = 1'b0;
    #SettleTime;
    check_controls("second reset asserted", 1'b0);
    @(negedge clk);
    apb_setup(1'b1, MaskLoAddr, MaskWriteData, MaskWriteStrobes);
    @(negedge clk);
    penable = 1'b1;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("write held in the second reset", 1'b0);
    end
    release_with_held_access("write held across the second reset");

    repeat (SettleCycles) @(negedge clk);
    check_controls("after the second reset", 1'b1);
    apb_read(MaskLoAddr, MaskAfterWrite, "MASK_LO written across the second reset");
    read_reset_values("after the second reset", MaskLoAddr);
    apb_read(StrayBeatsAddr, '0, "STRAY_BEATS after the second reset");

    // Third reset, falling inside the access phase of a write, which is held through it
    @(negedge clk);
    apb_setup(1'b1, LinesAddr, HeldLines, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    #ResetSkew;
    rst_n = 1'b0;
    #SettleTime;
    check_controls("third reset asserted in an access phase", 1'b0);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("write held in the third reset", 1'b0);
    end
    release_with_held_access("write held through the third reset");
    repeat (SettleCycles) @(negedge clk);
    apb_read(LinesAddr, HeldLines, "LINES written through the third reset");
    read_reset_values("after the third reset", LinesAddr);
    repeat (WatchCycles) begin
      check_controls("after the third reset", 1'b1);
      @(negedge clk);
    end

    if (outputs_taken != 0) fail($sformatf("%0d output beats taken", outputs_taken));
    if (checked_cycles == 0) fail("no edge watched");
    $display("%0d edges watched, %0d input beats taken", checked_cycles, beats_taken);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
