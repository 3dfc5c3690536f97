module tb;

  import cfi_pkg::*;
  import cfi_tb_pkg::*;
  import cfi_tests_pkg::*;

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

  // 360 MHz
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // a falling reset edge before the first clock, so a random start state is reset at once
  initial begin
    int start_seed;
    clock_if.rst_n = 1'b1;
    #0.2;

    // a random start state shows as known register outputs before reset
    if ($value$plusargs("random_init=%d", start_seed)) begin
      if ($isunknown({apb_if.irq_done, apb_if.irq_error}))
        cfi_tb_report::error("random start state asked for, but the design starts unknown");
      else $display("random start state %0d", start_seed);
    end
    #0.3;
    clock_if.rst_n = 1'b0;
  end

  cfi_top #(
    .AxiAddrW(TbAxiAddrW),
    .AxiIdW  (4),
    .AxiId   (TbAxiId)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (clock_if.rst_n),
    .s_axis_tvalid_i(axis_if.tvalid),
    .s_axis_tready_o(axis_if.tready),
    .s_axis_tdata_i (axis_if.tdata),
    .s_axis_tuser_i (axis_if.tuser),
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

  initial begin
    string name;
    cfi_env env;
    cfi_test_base test;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = cfi_tests_pkg::create(name);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $finish;
    end
    env = new(clock_if, axis_if, apb_if, axi_if, TbAxiId);
    env.test_name = name;
    test.attach(env);
    $display("test %s", name);

    // the start state is looked at before the first reset
    #1;
    test.run();
  end

endmodule
