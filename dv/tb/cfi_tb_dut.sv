module cfi_tb_dut #(
  parameter int unsigned AxiAddrW = 40,
  parameter logic [3:0] AxiId = '0
) (
  input logic clk,
  cfi_clock_if clock_if,
  cfi_axis_if axis_if,
  cfi_axi_if axi_if,
  cfi_apb_if apb_if
);

  cfi_top #(
    .AxiAddrW(AxiAddrW),
    .AxiIdW  (4),
    .AxiId   (AxiId)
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

endmodule
