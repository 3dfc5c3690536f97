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

  // control
  logic enable;
  cfi_cfg_t active_cfg;
  cfi_cfg_t pending_cfg;
  logic commit_pending;
  logic commit_apply;
  logic frame_active;
  logic group_accepted;
  logic group_dropped;
  logic beat_discarded;
  logic page_hold;
  logic page_hold_page;
  logic page_release;
  logic page_release_page;
  logic flash_line;
  logic frame_done;
  logic frame_aborted;
  logic axi_error;

  // coefficient reads
  logic proj_coef_read;
  logic [CoefAddrW-1:0] proj_coef_addr;
  logic [CoefRowW-1:0] proj_coef_data;
  logic sub_coef_read;
  logic [CoefAddrW-1:0] sub_coef_addr;
  logic [CoefRowW-1:0] sub_coef_data;

  // corner-turn writes
  logic ct_write;
  logic [BankAddrW-1:0] ct_write_addr;
  cfi_iq_t ct_write_data;
  logic ct_write_release;
  logic ct_write_ready;
  logic ct_write_ready_swap;
  logic desc_valid;
  logic desc_ready;
  cfi_ctx_t desc_ctx;
  logic [GroupW-1:0] desc_firing_len;

  // streams
  logic sample_valid;
  logic sample_ready;
  cfi_sample_beat_t sample_beat;
  logic filt_valid;
  logic filt_ready;
  cfi_filt_beat_t filt_beat;
  logic acf_valid;
  logic acf_ready;
  cfi_acf_beat_t acf_beat;
  logic sum_valid;
  logic sum_ready;
  cfi_sum_beat_t sum_beat;
  logic est_valid;
  logic est_ready;
  cfi_est_beat_t est_beat;
  logic rec_valid;
  logic rec_ready;
  cfi_rec_beat_t rec_beat;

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
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_done_o         (irq_done_o),
      .irq_error_o        (irq_error_o),
      .enable_o           (enable),
      .active_cfg_o       (active_cfg),
      .pending_cfg_o      (pending_cfg),
      .commit_pending_o   (commit_pending),
      .commit_apply_i     (commit_apply),
      .frame_active_i     (frame_active),
      .group_accepted_i   (group_accepted),
      .group_dropped_i    (group_dropped),
      .beat_discarded_i   (beat_discarded),
      .page_hold_i        (page_hold),
      .page_hold_page_i   (page_hold_page),
      .page_release_i     (page_release),
      .page_release_page_i(page_release_page),
      .proj_coef_read_i   (proj_coef_read),
      .proj_coef_addr_i   (proj_coef_addr),
      .proj_coef_data_o   (proj_coef_data),
      .sub_coef_read_i    (sub_coef_read),
      .sub_coef_addr_i    (sub_coef_addr),
      .sub_coef_data_o    (sub_coef_data),
      .flash_line_i       (flash_line),
      .frame_done_i       (frame_done),
      .frame_aborted_i    (frame_aborted),
      .axi_error_i        (axi_error)
  );

  cfi_ingest u_ingest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_tvalid_i   (s_axis_tvalid_i),
      .s_axis_tready_o   (s_axis_tready_o),
      .s_axis_tdata_i    (s_axis_tdata_i),
      .s_axis_tuser_i    (s_axis_tuser_i),
      .enable_i          (enable),
      .active_cfg_i      (active_cfg),
      .pending_cfg_i     (pending_cfg),
      .commit_pending_i  (commit_pending),
      .commit_apply_o    (commit_apply),
      .frame_active_o    (frame_active),
      .group_accepted_o  (group_accepted),
      .group_dropped_o   (group_dropped),
      .beat_discarded_o  (beat_discarded),
      .page_hold_o       (page_hold),
      .page_hold_page_o  (page_hold_page),
      .write_o           (ct_write),
      .write_addr_o      (ct_write_addr),
      .write_data_o      (ct_write_data),
      .write_release_o   (ct_write_release),
      .write_ready_i     (ct_write_ready),
      .write_ready_swap_i(ct_write_ready_swap),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready),
      .desc_ctx_o        (desc_ctx),
      .desc_firing_len_o (desc_firing_len)
  );

  cfi_corner_turn u_corner_turn (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (ct_write),
      .write_addr_i      (ct_write_addr),
      .write_data_i      (ct_write_data),
      .write_release_i   (ct_write_release),
      .write_ready_o     (ct_write_ready),
      .write_ready_swap_o(ct_write_ready_swap),
      .desc_valid_i      (desc_valid),
      .desc_ready_o      (desc_ready),
      .desc_ctx_i        (desc_ctx),
      .desc_firing_len_i (desc_firing_len),
      .m_valid_o         (sample_valid),
      .m_ready_i         (sample_ready),
      .m_beat_o          (sample_beat)
  );

  cfi_wall_filter u_wall_filter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_valid_i          (sample_valid),
      .s_ready_o          (sample_ready),
      .s_beat_i           (sample_beat),
      .proj_coef_read_o   (proj_coef_read),
      .proj_coef_addr_o   (proj_coef_addr),
      .proj_coef_data_i   (proj_coef_data),
      .sub_coef_read_o    (sub_coef_read),
      .sub_coef_addr_o    (sub_coef_addr),
      .sub_coef_data_i    (sub_coef_data),
      .page_release_o     (page_release),
      .page_release_page_o(page_release_page),
      .m_valid_o          (filt_valid),
      .m_ready_i          (filt_ready),
      .m_beat_o           (filt_beat)
  );

  cfi_autocorr u_autocorr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(filt_valid),
      .s_ready_o(filt_ready),
      .s_beat_i (filt_beat),
      .m_valid_o(acf_valid),
      .m_ready_i(acf_ready),
      .m_beat_o (acf_beat)
  );

  cfi_spatial_avg u_spatial_avg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(acf_valid),
      .s_ready_o(acf_ready),
      .s_beat_i (acf_beat),
      .m_valid_o(sum_valid),
      .m_ready_i(sum_ready),
      .m_beat_o (sum_beat)
  );

  cfi_estimator u_estimator (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(sum_valid),
      .s_ready_o(sum_ready),
      .s_beat_i (sum_beat),
      .m_valid_o(est_valid),
      .m_ready_i(est_ready),
      .m_beat_o (est_beat)
  );

  cfi_postproc u_postproc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_valid_i   (est_valid),
      .s_ready_o   (est_ready),
      .s_beat_i    (est_beat),
      .flash_line_o(flash_line),
      .m_valid_o   (rec_valid),
      .m_ready_i   (rec_ready),
      .m_beat_o    (rec_beat)
  );

  cfi_axi_writer #(
      .AxiAddrW(AxiAddrW),
      .AxiIdW  (AxiIdW),
      .AxiId   (AxiId)
  ) u_axi_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (rec_valid),
      .s_ready_o      (rec_ready),
      .s_beat_i       (rec_beat),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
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
      .frame_done_o   (frame_done),
      .frame_aborted_o(frame_aborted),
      .axi_error_o    (axi_error)
  );

endmodule
