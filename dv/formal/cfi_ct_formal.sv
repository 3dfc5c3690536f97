module cfi_ct_formal
  import cfi_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       s_axis_tvalid_i,
    input logic [1:0] s_axis_tuser_i,
    input logic       enable_i,
    input logic       commit_request_i,
    input logic [2:0] shape_sel_i,
    input logic [1:0] groups_sel_i,
    input logic       m_ready_i
);

  localparam int unsigned BankDepth = 8;
  localparam int unsigned TagW = 3;
  localparam int unsigned Shapes = 8;
  localparam logic [EnsW-1:0] ShapeEnsemble[Shapes] = '{2, 2, 4, 3, 3, 2, 4, 4};
  localparam logic [GateW-1:0] ShapeGates[Shapes] = '{2, 1, 1, 2, 1, 2, 2, 1};
  localparam logic [BeamW-1:0] ShapeBeams[Shapes] = '{1, 2, 1, 1, 2, 2, 1, 2};

  logic init_q = 1'b1;

  cfi_cfg_t active_cfg_q;
  cfi_cfg_t pending_cfg;
  logic pending_q;
  logic commit_apply;

  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic write;
  logic [BankAddrW-1:0] write_addr;
  cfi_iq_t write_data;
  logic write_release;
  logic write_ready;
  logic write_ready_swap;
  logic desc_valid;
  logic desc_ready;
  cfi_ctx_t desc_ctx;
  logic [GroupW-1:0] desc_firing_len;
  logic m_valid;
  cfi_sample_beat_t m_beat;

  logic [TagW-1:0] released_q;
  logic [TagW-1:0] read_groups_q;
  logic [TagW-1:0] beat_tag;
  logic beat_first;
  logic [TagW-1:0] expected_tag;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only, every later reset reaches the same state with other memory contents
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // configuration offered for the next commit, E x G x B of 4 to 8 samples
  always_comb begin
    pending_cfg = CfgReset;
    pending_cfg.page = 1'b0;
    pending_cfg.groups = SlotW'(groups_sel_i);
    pending_cfg.ensemble = ShapeEnsemble[shape_sel_i];
    pending_cfg.gates = ShapeGates[shape_sel_i];
    pending_cfg.beams = ShapeBeams[shape_sel_i];
  end

  always_comb begin
    assume (groups_sel_i != 2'd0);
  end

  // control: a pending commit applies at once while disabled, else at the ingest's request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= CfgReset;
      pending_q <= 1'b1;
    end else begin
      if (pending_q && (!enable_i || commit_apply)) begin
        active_cfg_q <= pending_cfg;
      end
      if (commit_request_i) begin
        pending_q <= 1'b1;
      end else if (pending_q && (!enable_i || commit_apply)) begin
        pending_q <= 1'b0;
      end
    end
  end

  // the reset set does not fit the small bank, so a commit is pending out of reset and the block is
  // held disabled until it has applied
  always_comb begin
    if (rst_ni && (active_cfg_q.gates == CfgReset.gates)) begin
      assume (!enable_i);
    end
  end

  // every sample carries the index that its group has if it completes well-formed
  assign s_axis_tdata = 32'(released_q + TagW'(write_release));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
      read_groups_q <= '0;
    end else begin
      released_q <= released_q + TagW'(write_release);
      if (m_valid && m_ready_i && !m_beat.mark.token && beat_first) begin
        read_groups_q <= read_groups_q + 1'b1;
      end
    end
  end

  cfi_ingest u_ingest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_tvalid_i   (s_axis_tvalid_i),
      .s_axis_tready_o   (s_axis_tready),
      .s_axis_tdata_i    (s_axis_tdata),
      .s_axis_tuser_i    (s_axis_tuser_i),
      .enable_i          (enable_i),
      .active_cfg_i      (active_cfg_q),
      .pending_cfg_i     (pending_cfg),
      .commit_pending_i  (pending_q),
      .commit_apply_o    (commit_apply),
      .frame_active_o    (),
      .group_accepted_o  (),
      .group_dropped_o   (),
      .beat_discarded_o  (),
      .page_hold_o       (),
      .page_hold_page_o  (),
      .write_o           (write),
      .write_addr_o      (write_addr),
      .write_data_o      (write_data),
      .write_release_o   (write_release),
      .write_ready_i     (write_ready),
      .write_ready_swap_i(write_ready_swap),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready),
      .desc_ctx_o        (desc_ctx),
      .desc_firing_len_o (desc_firing_len)
  );

  cfi_corner_turn #(
      .BankDepth(BankDepth)
  ) u_corner_turn (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write),
      .write_addr_i      (write_addr),
      .write_data_i      (write_data),
      .write_release_i   (write_release),
      .write_ready_o     (write_ready),
      .write_ready_swap_o(write_ready_swap),
      .desc_valid_i      (desc_valid),
      .desc_ready_o      (desc_ready),
      .desc_ctx_i        (desc_ctx),
      .desc_firing_len_i (desc_firing_len),
      .m_valid_o         (m_valid),
      .m_ready_i         (m_ready_i),
      .m_beat_o          (m_beat)
  );

  FormalAddrInBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!write || (32'(write_addr) < BankDepth)));

`ifdef CFI_FORMAL_DATA
  // write ordering seen in the data: every sample of the k-th group read carries tag k
  assign beat_tag = TagW'(m_beat.iq);
  assign beat_first = m_beat.mark.first_line && m_beat.mark.first_gate && m_beat.mark.first_sample;
  assign expected_tag = beat_first ? read_groups_q : read_groups_q - 1'b1;

  FormalGroupData :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_valid || m_beat.mark.token || (beat_tag == expected_tag)));
  FormalNoGroupUnreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_q - read_groups_q <= TagW'(4)));
`else
  assign beat_tag = '0;
  assign beat_first = 1'b0;
  assign expected_tag = '0;
`endif

endmodule
