module cfi_ctrl_formal
  import cfi_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [ ApbAddrW-1:0] paddr_i,
    input logic [ ApbDataW-1:0] pwdata_i,
    input logic [          3:0] pstrb_i,
    input logic [          2:0] pprot_i,
    input logic                 commit_apply_i,
    input logic                 frame_active_i,
    input logic                 group_accepted_i,
    input logic                 group_dropped_i,
    input logic                 beat_discarded_i,
    input logic                 page_hold_i,
    input logic                 page_hold_page_i,
    input logic                 page_release_i,
    input logic                 page_release_page_i,
    input logic                 proj_coef_read_i,
    input logic [CoefAddrW-1:0] proj_coef_addr_i,
    input logic                 sub_coef_read_i,
    input logic [CoefAddrW-1:0] sub_coef_addr_i,
    input logic                 flash_line_i,
    input logic                 frame_done_i,
    input logic                 frame_aborted_i,
    input logic                 axi_error_i
);

  logic init_q = 1'b1;
  logic setup_q;
  logic [ApbAddrW-1:0] setup_addr_q;
  logic setup_write_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

`ifdef CFI_FORMAL_FREE_START
  // no reset, so every register starts from any value and a counter can start at its limit
  always_comb begin
    assume (rst_ni);
    if (init_q) begin
      assume (!psel_i);
    end
  end
`else
  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end
`endif

  // apb protocol: an access phase follows its setup phase with the same address and direction
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
      setup_addr_q <= '0;
      setup_write_q <= 1'b0;
    end else begin
      setup_q <= psel_i && !penable_i;
      setup_addr_q <= paddr_i;
      setup_write_q <= pwrite_i;
    end
  end

  always_comb begin
    assume (!penable_i || psel_i);
    assume (setup_q == (psel_i && penable_i));
    if (setup_q) begin
      assume (paddr_i == setup_addr_q);
      assume (pwrite_i == setup_write_q);
    end
  end

  cfi_ctrl u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (),
      .pready_o           (),
      .pslverr_o          (),
      .irq_done_o         (),
      .irq_error_o        (),
      .enable_o           (),
      .active_cfg_o       (),
      .pending_cfg_o      (),
      .commit_pending_o   (),
      .commit_apply_i     (commit_apply_i),
      .frame_active_i     (frame_active_i),
      .group_accepted_i   (group_accepted_i),
      .group_dropped_i    (group_dropped_i),
      .beat_discarded_i   (beat_discarded_i),
      .page_hold_i        (page_hold_i),
      .page_hold_page_i   (page_hold_page_i),
      .page_release_i     (page_release_i),
      .page_release_page_i(page_release_page_i),
      .proj_coef_read_i   (proj_coef_read_i),
      .proj_coef_addr_i   (proj_coef_addr_i),
      .proj_coef_data_o   (),
      .sub_coef_read_i    (sub_coef_read_i),
      .sub_coef_addr_i    (sub_coef_addr_i),
      .sub_coef_data_o    (),
      .flash_line_i       (flash_line_i),
      .frame_done_i       (frame_done_i),
      .frame_aborted_i    (frame_aborted_i),
      .axi_error_i        (axi_error_i)
  );

endmodule
