// stands in for cfi_top around the gate-level netlist, whose top module is renamed cfi_top_netlist. The
// netlist is built at the default parameters, so another AXI ID is applied here.
module cfi_top
  import cfi_pkg::*;
#(
    parameter int unsigned AxiAddrW = 40,
    parameter int unsigned AxiIdW = 4,
    parameter logic [AxiIdW-1:0] AxiId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // sample stream
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,
    input  logic [ 1:0] s_axis_tuser_i,

    // record writes
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic [         3:0] m_axi_awqos_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    // registers
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_done_o,
    output logic irq_error_o
);

  localparam int unsigned NetlistAxiAddrW = 40;
  localparam int unsigned NetlistAxiIdW = 4;
  localparam logic [NetlistAxiIdW-1:0] NetlistAxiId = '0;

  logic [NetlistAxiIdW-1:0] netlist_awid;

  if (AxiAddrW != NetlistAxiAddrW || AxiIdW != NetlistAxiIdW) begin : gen_width_check
    initial
      $fatal(
          1, "the netlist is built for AxiAddrW %0d and AxiIdW %0d", NetlistAxiAddrW, NetlistAxiIdW
      );
  end

  // the netlist drives its own constant ID, which is moved to the requested one
  assign m_axi_awid_o = netlist_awid ^ NetlistAxiId ^ AxiId;

  cfi_top_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (netlist_awid),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_done_o     (irq_done_o),
      .irq_error_o    (irq_error_o)
  );

endmodule
