module cfi_das_tb_dut
  import cfi_das_pkg::*;
  import cfi_das_tb_pkg::*;
(
  input logic clk,
  cfi_das_clock_if clock_if,
  cfi_das_in_if in_if,
  cfi_das_out_if out_if,
  cfi_das_apb_if apb_if
);

  logic rst_n;
  logic line_access;
  logic access_phase;

  assign rst_n = clock_if.rst_n;
  assign line_access = apb_if.paddr[15];
  assign access_phase = apb_if.psel && apb_if.penable;

  cfi_das_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_axis_tvalid_i(in_if.tvalid),
    .s_axis_tready_o(in_if.tready),
    .s_axis_tdata_i (in_if.tdata),
    .s_axis_tuser_i (in_if.tuser),
    .m_axis_tvalid_o(out_if.tvalid),
    .m_axis_tready_i(out_if.tready),
    .m_axis_tdata_o (out_if.tdata),
    .m_axis_tuser_o (out_if.tuser),
    .m_axis_tlast_o (out_if.tlast),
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

  // no port offers or takes a transfer in reset
  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
                   in_if.tready === 1'b0 && out_if.tvalid === 1'b0 && apb_if.pready === 1'b0 &&
                   apb_if.irq_done === 1'b0 && apb_if.irq_error === 1'b0 && apb_if.pslverr === 1'b0)
  else cfi_das_tb_report::error($sformatf("port active in reset"));

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({in_if.tready, out_if.tvalid, apb_if.pready, apb_if.pslverr,
                                apb_if.irq_done, apb_if.irq_error}))
  else cfi_das_tb_report::error($sformatf("control output unknown"));

  output_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_if.tvalid |-> !$isunknown({out_if.tdata, out_if.tuser, out_if.tlast}))
  else cfi_das_tb_report::error($sformatf("m_axis payload unknown while valid"));

  // both streams: a beat offered stays, unchanged, until it is taken
  output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_if.tvalid && !out_if.tready |=>
                   out_if.tvalid && $stable({out_if.tdata, out_if.tuser, out_if.tlast}))
  else cfi_das_tb_report::error($sformatf("m_axis beat withdrawn or changed before it was taken"));

  input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_if.tvalid && !in_if.tready |=> in_if.tvalid && $stable({in_if.tdata, in_if.tuser}))
  else cfi_das_tb_report::error($sformatf("s_axis beat withdrawn or changed before it was taken"));

  input_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_if.tvalid |-> !$isunknown({in_if.tdata, in_if.tuser}))
  else cfi_das_tb_report::error($sformatf("s_axis payload unknown while valid"));

  // apb: register accesses without a wait state out of reset, the line table window with exactly two
  register_no_wait :
  assert property (@(posedge clk) rst_n && $past(rst_n) && access_phase && !line_access |-> apb_if.pready)
  else
    cfi_das_tb_report::error($sformatf("PREADY low in a register access phase out of reset, address %04h",
                                       apb_if.paddr));

  line_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(access_phase) && line_access && $past(rst_n) |->
                   !apb_if.pready ##1 !apb_if.pready ##1 apb_if.pready)
  else
    cfi_das_tb_report::error($sformatf("line table access at %04h without exactly two wait states",
                                       apb_if.paddr));

  apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !access_phase |-> !apb_if.pslverr)
  else cfi_das_tb_report::error($sformatf("PSLVERR high outside an access phase"));

  // page contents are undefined until written, so only the register block must read known
  apb_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_phase && apb_if.pready && !apb_if.pwrite && apb_if.paddr < RegPositionBase |->
                   !$isunknown({apb_if.prdata, apb_if.pslverr}))
  else cfi_das_tb_report::error($sformatf("PRDATA unknown at a completed read of %04h", apb_if.paddr));

  apb_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_phase && !apb_if.pready |=>
                   access_phase && $stable({apb_if.paddr, apb_if.pwrite, apb_if.pwdata, apb_if.pstrb}))
  else cfi_das_tb_report::error($sformatf("APB master changed a transfer before PREADY"));

endmodule
