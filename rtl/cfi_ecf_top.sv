`include "cfi_assert.svh"

module cfi_ecf_top
  import cfi_ecf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // frames in
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [        31:0] s_axis_tdata_i,
    input  logic [TuserInW-1:0] s_axis_tuser_i,

    // filtered ensembles out
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [         31:0] m_axis_tdata_o,
    output logic [TuserOutW-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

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
  cfi_ecf_cfg_t active_cfg;
  cfi_ecf_cfg_t pending_cfg;
  logic commit_pending;
  logic commit_apply;
  logic block_open;
  logic block_accepted;
  logic block_dropped;
  logic stray_beat;
  logic block_done;
  logic saturated;

  // start page holds and start-basis reads
  logic page_hold;
  logic page_hold_page;
  logic page_drop;
  logic page_drop_page;
  logic start_release;
  logic start_release_page;
  logic start_read;
  logic [StartAddrW-1:0] start_addr;
  logic start_grant;
  logic [StartRowW-1:0] start_data;

  // solver status
  logic status_valid;
  cfi_ecf_status_t status;
  logic [VectorsMax-1:0][RitzW-1:0] ritz;
  logic warm_valid;

  // corner-turn writes
  logic ct_write;
  logic [BankAddrW-1:0] ct_write_addr;
  cfi_ecf_iq_t ct_write_data;
  logic ct_write_release;
  logic [1:0] ct_write_ready;
  logic desc_valid;
  logic desc_ready;
  cfi_ecf_desc_t desc;

  // correlation handover
  logic store_free;
  logic col_write;
  logic [FrameIdxW-1:0] col_index;
  cfi_ecf_corr_t [FramesMax-1:0] col_data;
  logic col_last;
  logic [TraceW-1:0] col_trace;
  cfi_ecf_cfg_t col_cfg;

  // basis publication
  logic basis_write;
  logic basis_page;
  logic [BasisAddrW-1:0] basis_addr;
  logic [BasisRowW-1:0] basis_data;
  logic page_release;
  logic page_release_page;
  logic publish_valid;
  logic publish_ready;
  cfi_ecf_publish_t publish;

  // streams
  logic ct_valid;
  logic ct_ready;
  cfi_ecf_beat_t ct_beat;
  logic corr_valid;
  logic corr_ready;
  cfi_ecf_beat_t corr_beat;
  logic store_valid;
  logic store_ready;
  cfi_ecf_filt_in_t store_beat;
  logic filt_valid;
  logic filt_ready;
  cfi_ecf_filt_beat_t filt_beat;

  cfi_ecf_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_done_o          (irq_done_o),
      .irq_error_o         (irq_error_o),
      .enable_o            (enable),
      .active_cfg_o        (active_cfg),
      .pending_cfg_o       (pending_cfg),
      .commit_pending_o    (commit_pending),
      .commit_apply_i      (commit_apply),
      .block_open_i        (block_open),
      .block_accepted_i    (block_accepted),
      .block_dropped_i     (block_dropped),
      .stray_beat_i        (stray_beat),
      .block_done_i        (block_done),
      .saturated_i         (saturated),
      .page_hold_i         (page_hold),
      .page_hold_page_i    (page_hold_page),
      .page_drop_i         (page_drop),
      .page_drop_page_i    (page_drop_page),
      .start_release_i     (start_release),
      .start_release_page_i(start_release_page),
      .start_read_i        (start_read),
      .start_addr_i        (start_addr),
      .start_grant_o       (start_grant),
      .start_data_o        (start_data),
      .status_valid_i      (status_valid),
      .status_i            (status),
      .ritz_i              (ritz),
      .warm_valid_i        (warm_valid)
  );

  cfi_ecf_ingest u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .enable_i        (enable),
      .active_cfg_i    (active_cfg),
      .pending_cfg_i   (pending_cfg),
      .commit_pending_i(commit_pending),
      .commit_apply_o  (commit_apply),
      .block_open_o    (block_open),
      .block_accepted_o(block_accepted),
      .block_dropped_o (block_dropped),
      .stray_beat_o    (stray_beat),
      .page_hold_o     (page_hold),
      .page_hold_page_o(page_hold_page),
      .page_drop_o     (page_drop),
      .page_drop_page_o(page_drop_page),
      .write_o         (ct_write),
      .write_addr_o    (ct_write_addr),
      .write_data_o    (ct_write_data),
      .write_release_o (ct_write_release),
      .write_ready_i   (ct_write_ready),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc)
  );

  cfi_ecf_corner_turn u_corner_turn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (ct_write),
      .write_addr_i   (ct_write_addr),
      .write_data_i   (ct_write_data),
      .write_release_i(ct_write_release),
      .write_ready_o  (ct_write_ready),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .m_valid_o      (ct_valid),
      .m_ready_i      (ct_ready),
      .m_beat_o       (ct_beat)
  );

  cfi_ecf_correlator u_correlator (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_valid_i   (ct_valid),
      .s_ready_o   (ct_ready),
      .s_beat_i    (ct_beat),
      .m_valid_o   (corr_valid),
      .m_ready_i   (corr_ready),
      .m_beat_o    (corr_beat),
      .store_free_i(store_free),
      .col_write_o (col_write),
      .col_index_o (col_index),
      .col_data_o  (col_data),
      .col_last_o  (col_last),
      .col_trace_o (col_trace),
      .col_cfg_o   (col_cfg)
  );

  cfi_ecf_solver u_solver (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable),
      .store_free_o        (store_free),
      .col_write_i         (col_write),
      .col_index_i         (col_index),
      .col_data_i          (col_data),
      .col_last_i          (col_last),
      .col_trace_i         (col_trace),
      .col_cfg_i           (col_cfg),
      .start_read_o        (start_read),
      .start_addr_o        (start_addr),
      .start_grant_i       (start_grant),
      .start_data_i        (start_data),
      .start_release_o     (start_release),
      .start_release_page_o(start_release_page),
      .basis_write_o       (basis_write),
      .basis_page_o        (basis_page),
      .basis_addr_o        (basis_addr),
      .basis_data_o        (basis_data),
      .page_release_i      (page_release),
      .page_release_page_i (page_release_page),
      .publish_valid_o     (publish_valid),
      .publish_ready_i     (publish_ready),
      .publish_o           (publish),
      .status_valid_o      (status_valid),
      .status_o            (status),
      .ritz_o              (ritz),
      .warm_valid_o        (warm_valid)
  );

  cfi_ecf_block_store u_block_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (corr_valid),
      .s_ready_o      (corr_ready),
      .s_beat_i       (corr_beat),
      .publish_valid_i(publish_valid),
      .publish_ready_o(publish_ready),
      .publish_i      (publish),
      .m_valid_o      (store_valid),
      .m_ready_i      (store_ready),
      .m_beat_o       (store_beat)
  );

  cfi_ecf_filter u_filter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_valid_i          (store_valid),
      .s_ready_o          (store_ready),
      .s_beat_i           (store_beat),
      .basis_write_i      (basis_write),
      .basis_page_i       (basis_page),
      .basis_addr_i       (basis_addr),
      .basis_data_i       (basis_data),
      .page_release_o     (page_release),
      .page_release_page_o(page_release_page),
      .m_valid_o          (filt_valid),
      .m_ready_i          (filt_ready),
      .m_beat_o           (filt_beat)
  );

  cfi_ecf_output u_output (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_valid_i      (filt_valid),
      .s_ready_o      (filt_ready),
      .s_beat_i       (filt_beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .block_done_o   (block_done),
      .saturated_o    (saturated)
  );

  // start pages against the page rule at the ports, as in the control's proof
`ifndef SYNTHESIS
  localparam int unsigned RuleCountW = 6;

  logic rule_block_start;
  logic rule_start_page;
  logic rule_window_write;
  logic rule_window_page;
  logic [Pages-1:0] rule_held;
  logic [Pages-1:0] rule_named;
  logic [RuleCountW-1:0] rule_count_q[Pages];

  assign rule_block_start = s_axis_tvalid_i && s_axis_tready_o && enable
                            && s_axis_tuser_i[TuserBlockBit];
  assign rule_start_page = commit_pending ? pending_cfg.start_page : active_cfg.start_page;
  assign rule_window_write = psel_i && penable_i && pready_o && pwrite_i && paddr_i[ApbAddrW-1];
  assign rule_window_page = paddr_i[ApbAddrW-2];

  for (genvar p = 0; p < Pages; p++) begin : gen_page_rule
    logic captured;
    logic dropped;
    logic released;

    assign captured = rule_block_start && (rule_start_page == 1'(p));
    assign dropped = page_drop && (page_drop_page == 1'(p));
    assign released = start_release && (start_release_page == 1'(p));
    assign rule_held[p] = (rule_count_q[p] != '0) || captured;
    assign rule_named[p] = enable && ((active_cfg.start_page == 1'(p))
                                      || (pending_cfg.start_page == 1'(p)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rule_count_q[p] <= '0;
      end else begin
        rule_count_q[p] <= rule_count_q[p] + RuleCountW'(captured) - RuleCountW'(dropped)
                           - RuleCountW'(released);
      end
    end
  end

  `CFI_ASSERT(PageHeldRefused, rule_window_write && rule_held[rule_window_page] |-> pslverr_o)
  `CFI_ASSERT(
      PageFreeWritten,
      rule_window_write && !rule_held[rule_window_page] && !rule_named[rule_window_page] |-> !pslverr_o)
`endif

endmodule
