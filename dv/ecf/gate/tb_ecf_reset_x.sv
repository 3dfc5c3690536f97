module tb_ecf_reset_x;

  localparam time HalfPeriod = 1.389ns;
  localparam int unsigned PowerUpCycles = 3;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned WatchCycles = 32;
  localparam int unsigned CountCycles = 16;
  localparam int unsigned TimeoutCycles = 2000;

  localparam int unsigned AddrW = 12;
  localparam int unsigned DataW = 32;
  localparam int unsigned TuserInW = 2;
  localparam int unsigned TuserOutW = 6;

  typedef struct {
    logic [AddrW-1:0] addr;
    logic [DataW-1:0] value;
    string name;
  } reg_reset_t;

  // reset values of the register map
  localparam logic [AddrW-1:0] StrayBeatsAddr = 'h088;
  localparam logic [AddrW-1:0] UnmappedAddr = 'h050;
  reg_reset_t reset_values[] = '{
      '{'h000, 32'hECF0_0101, "ID"},
      '{'h004, 32'h0000_0000, "CONTROL"},
      '{'h008, 32'h0000_0000, "STATUS"},
      '{'h00C, 32'h0000_0000, "IRQ_STATUS"},
      '{'h010, 32'h0000_0000, "IRQ_ENABLE"},
      '{'h020, 32'h0000_0010, "FRAMES"},
      '{'h024, 32'h0000_0200, "PIXELS"},
      '{'h028, 32'h0000_0404, "SUBSPACE"},
      '{'h02C, 32'h0200_0002, "RANK"},
      '{'h030, 32'h0000_0100, "TAU"},
      '{'h034, 32'h0000_0000, "START"},
      '{'h038, 32'h0000_0000, "GAIN"},
      '{'h040, 32'h0000_0000, "LAST_BLOCK"},
      '{'h060, 32'h0000_0000, "RITZ0"},
      '{'h07C, 32'h0000_0000, "RITZ7"},
      '{'h080, 32'h0000_0000, "BLOCKS_DONE"},
      '{'h084, 32'h0000_0000, "BLOCKS_DROPPED"},
      '{'h08C, 32'h0000_0000, "SATURATED"}
  };

  logic clk;
  logic rst_n;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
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

  cfi_ecf_top u_dut (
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

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= TimeoutCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check_bit(string name, logic value, logic expected, string phase);
    if ($isunknown(value)) fail($sformatf("%s: %s is %b", phase, name, value));
    else if (value !== expected)
      fail($sformatf("%s: %s is %b, expected %b", phase, name, value, expected));
  endfunction

  // control outputs and the values that the interface specification gives them
  function automatic void check_controls(string phase, logic ready);
    check_bit("s_axis_tready_o", s_axis_tready, ready, phase);
    check_bit("m_axis_tvalid_o", m_axis_tvalid, 1'b0, phase);
    check_bit("pready_o", pready, ready, phase);
    check_bit("pslverr_o", pslverr, 1'b0, phase);
    check_bit("irq_done_o", irq_done, 1'b0, phase);
    check_bit("irq_error_o", irq_error, 1'b0, phase);
  endfunction

  task automatic apb_read(input logic [AddrW-1:0] addr, input logic [DataW-1:0] expected,
                          input logic error_expected, input string name);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    if ($isunknown({prdata, pslverr})) begin
      fail($sformatf("read of %s: data %h, error %b", name, prdata, pslverr));
    end else begin
      if (pslverr !== error_expected) fail($sformatf("read of %s: error %b", name, pslverr));
      if (prdata !== expected)
        fail($sformatf("read of %s: data %h, expected %h", name, prdata, expected));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;
  endtask

  initial begin
    errors        = 0;
    cycles        = 0;

    // idle inputs, reset not yet asserted
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    // clocks with an unknown state
    repeat (PowerUpCycles) @(posedge clk);

    // in reset
    @(negedge clk);
    rst_n = 1'b0;
    #1ps;
    check_controls("reset asserted", 1'b0);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in reset", 1'b0);
    end

    // release between edges with a beat offered, which the block takes in the first cycle after reset as a
    // stray beat
    rst_n = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = 32'h0001_0001;
    #1ps;
    check_controls("reset released", 1'b0);
    @(posedge clk);
    @(negedge clk);
    check_controls("first edge after reset", 1'b1);
    @(negedge clk);
    s_axis_tvalid = 1'b0;

    repeat (SettleCycles) @(negedge clk);
    repeat (WatchCycles) begin
      check_controls("after reset", 1'b1);
      @(negedge clk);
    end

    // register reset values, the stray beat's count and an error response
    foreach (reset_values[i]) begin
      apb_read(reset_values[i].addr, reset_values[i].value, 1'b0, reset_values[i].name);
    end
    repeat (CountCycles) @(negedge clk);
    apb_read(StrayBeatsAddr, 32'd1, 1'b0, "STRAY_BEATS");
    apb_read(UnmappedAddr, '0, 1'b1, "an unmapped address");
    repeat (SettleCycles) @(negedge clk);
    check_controls("after reads", 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
