module tb_reset_x;

  import cfi_pkg::*;

  localparam time HalfPeriod = 1.389ns;
  localparam int unsigned PowerUpCycles = 3;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned WatchCycles = 32;
  localparam int unsigned TimeoutCycles = 1000;

  localparam logic [ApbAddrW-1:0] IdAddr = 'h000;
  localparam logic [ApbAddrW-1:0] ControlAddr = 'h004;
  localparam logic [ApbAddrW-1:0] StatusAddr = 'h008;
  localparam logic [ApbAddrW-1:0] IrqStatusAddr = 'h00C;
  localparam logic [ApbAddrW-1:0] UnmappedAddr = 'hA80;

  logic clk;
  logic rst_n;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic [1:0] s_axis_tuser;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiDataW-1:0] m_axi_wdata;
  logic [AxiStrbW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq_done;
  logic irq_error;

  int unsigned errors;
  int unsigned cycles;

  cfi_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awlock_o (m_axi_awlock),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awqos_o  (m_axi_awqos),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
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

  // control outputs and the values the interface specification gives them
  function automatic void check_controls(string phase, logic tready, logic bready, logic ready);
    check_bit("s_axis_tready_o", s_axis_tready, tready, phase);
    check_bit("m_axi_awvalid_o", m_axi_awvalid, 1'b0, phase);
    check_bit("m_axi_wvalid_o", m_axi_wvalid, 1'b0, phase);
    check_bit("m_axi_bready_o", m_axi_bready, bready, phase);
    check_bit("pready_o", pready, ready, phase);
    check_bit("pslverr_o", pslverr, 1'b0, phase);
    check_bit("irq_done_o", irq_done, 1'b0, phase);
    check_bit("irq_error_o", irq_error, 1'b0, phase);
  endfunction

  task automatic apb_read(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                          input logic error_expected);
    @(negedge clk);
    psel  = 1'b1;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    if ($isunknown({prdata, pslverr})) begin
      fail($sformatf("read of 0x%03h: data %h, error %b", addr, prdata, pslverr));
    end else begin
      if (pslverr !== error_expected) fail($sformatf("read of 0x%03h: error %b", addr, pslverr));
      if (prdata !== expected)
        fail($sformatf("read of 0x%03h: data %h, expected %h", addr, prdata, expected));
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
    m_axi_awready = 1'b0;
    m_axi_wready  = 1'b0;
    m_axi_bvalid  = 1'b0;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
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
    check_controls("reset asserted", 1'b0, 1'b0, 1'b0);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_controls("in reset", 1'b0, 1'b0, 1'b0);
    end

    // release between edges, then the first edge out of reset
    rst_n = 1'b1;
    #1ps;
    check_controls("reset released", 1'b0, 1'b0, 1'b0);
    @(posedge clk);
    @(negedge clk);
    check_controls("first edge after reset", 1'b0, 1'b1, 1'b1);

    repeat (SettleCycles) @(negedge clk);
    repeat (WatchCycles) begin
      check_controls("after reset", 1'b0, 1'b1, 1'b1);
      @(negedge clk);
    end

    // register reset values and an error response
    apb_read(IdAddr, BlockId, 1'b0);
    apb_read(ControlAddr, '0, 1'b0);
    apb_read(StatusAddr, '0, 1'b0);
    apb_read(IrqStatusAddr, '0, 1'b0);
    apb_read(UnmappedAddr, '0, 1'b1);
    repeat (SettleCycles) @(negedge clk);
    check_controls("after reads", 1'b0, 1'b1, 1'b1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
