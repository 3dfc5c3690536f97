module cfi_ecf_tb_dut
  import cfi_ecf_pkg::*;
(
  input logic clk,
  cfi_ecf_clock_if clock_if,
  cfi_ecf_in_if in_if,
  cfi_ecf_out_if out_if,
  cfi_ecf_apb_if apb_if
);

  logic rst_n;
  assign rst_n = clock_if.rst_n;

  cfi_ecf_top u_dut (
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
  else $error("port active in reset");

  // control outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({in_if.tready, out_if.tvalid, apb_if.pready, apb_if.pslverr,
                                apb_if.irq_done, apb_if.irq_error}))
  else $error("control output unknown");

  output_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_if.tvalid |-> !$isunknown({out_if.tdata, out_if.tuser, out_if.tlast}))
  else $error("m_axis payload unknown while valid");

  // a beat offered on m_axis stays, unchanged, until it is taken
  output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_if.tvalid && !out_if.tready |=>
                   out_if.tvalid && $stable({out_if.tdata, out_if.tuser, out_if.tlast}))
  else $error("m_axis beat withdrawn or changed before it was taken");

  // apb: no wait state out of reset, error response only in access phases, read data known outside the
  // start-basis window, whose words are undefined until written
  apb_no_wait :
  assert property (@(posedge clk) rst_n && $past(rst_n) && apb_if.psel && apb_if.penable |->
                   apb_if.pready)
  else $error("PREADY low in an access phase out of reset");

  apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(apb_if.psel && apb_if.penable) |-> !apb_if.pslverr)
  else $error("PSLVERR high outside an access phase");

  apb_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_if.psel && apb_if.penable && apb_if.pready && !apb_if.pwrite &&
                   apb_if.paddr < RegStartBase |-> !$isunknown(apb_if.prdata))
  else $error("PRDATA unknown at a completed read of %03h", apb_if.paddr);

endmodule
