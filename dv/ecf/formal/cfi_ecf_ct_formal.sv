module cfi_ecf_ct_formal
  import cfi_ecf_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                s_axis_tvalid_i,
    input logic [TuserInW-1:0] s_axis_tuser_i,
    input logic                enable_i,
    input logic                commit_request_i,
    input logic [         1:0] shape_sel_i,
    input logic                m_ready_i
);

  localparam int unsigned BankDepth = 16;
  localparam int unsigned Shapes = 4;
  localparam int unsigned TagW = 4;
  localparam logic [PixelsW-1:0] ShapePixels[Shapes] = '{2, 3, 2, 4};
  localparam logic [FramesW-1:0] ShapeFrames[Shapes] = '{2, 2, 4, 3};

  logic init_q = 1'b1;

  cfi_ecf_cfg_t active_cfg_q;
  cfi_ecf_cfg_t pending_cfg;
  logic pending_q;
  logic commit_apply;

  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic write;
  logic [BankAddrW-1:0] write_addr;
  cfi_ecf_iq_t write_data;
  logic write_release;
  logic [1:0] write_ready;
  logic desc_valid;
  logic desc_ready;
  cfi_ecf_desc_t desc;
  logic m_valid;
  cfi_ecf_beat_t m_beat;

  localparam int unsigned ReleasedDepth = 4;

  logic block_start_in;
  logic [TagW-1:0] starts_q;
  logic [TagW-1:0] read_blocks_q;
  logic [TagW-1:0] released_tag_q[ReleasedDepth];
  logic [1:0] released_wr_q;
  logic [1:0] released_rd_q;
  logic [2:0] released_count_q;
  logic [TagW-1:0] block_tag_q;
  logic take_first;
  logic [TagW-1:0] beat_tag;
  logic [TagW-1:0] expected_tag;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // configuration offered for the next commit, P x N of 4 to 12 samples
  always_comb begin
    pending_cfg = CfgReset;
    pending_cfg.pixels = ShapePixels[shape_sel_i];
    pending_cfg.frames = ShapeFrames[shape_sel_i];
  end

  // control: a pending commit applies at once while disabled, else at the ingest's block start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= CfgReset;
      active_cfg_q.pixels <= ShapePixels[0];
      active_cfg_q.frames <= ShapeFrames[0];
      pending_q <= 1'b0;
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

  // every sample carries the index of its block among all block starts, dropped blocks included
  assign block_start_in = s_axis_tvalid_i && s_axis_tready && enable_i
                          && s_axis_tuser_i[TuserBlockBit];
  assign s_axis_tdata = 32'(starts_q + TagW'(block_start_in));
  assign take_first = m_valid && m_ready_i && m_beat.mark.block_first;

  // the tags of released blocks in release order, and the tag of the block being read out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q <= '0;
      read_blocks_q <= '0;
      released_wr_q <= '0;
      released_rd_q <= '0;
      released_count_q <= '0;
      block_tag_q <= '0;
    end else begin
      starts_q <= starts_q + TagW'(block_start_in);
      if (write_release) begin
        released_tag_q[released_wr_q] <= starts_q;
        released_wr_q <= released_wr_q + 1'b1;
      end
      if (take_first) begin
        read_blocks_q <= read_blocks_q + 1'b1;
        block_tag_q   <= released_tag_q[released_rd_q];
        released_rd_q <= released_rd_q + 1'b1;
      end
      released_count_q <= released_count_q + 3'(write_release) - 3'(take_first);
    end
  end

  cfi_ecf_ingest u_ingest (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .enable_i        (enable_i),
      .active_cfg_i    (active_cfg_q),
      .pending_cfg_i   (pending_cfg),
      .commit_pending_i(pending_q),
      .commit_apply_o  (commit_apply),
      .block_open_o    (),
      .block_accepted_o(),
      .block_dropped_o (),
      .stray_beat_o    (),
      .page_hold_o     (),
      .page_hold_page_o(),
      .page_drop_o     (),
      .page_drop_page_o(),
      .write_o         (write),
      .write_addr_o    (write_addr),
      .write_data_o    (write_data),
      .write_release_o (write_release),
      .write_ready_i   (write_ready),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc)
  );

  cfi_ecf_corner_turn #(
      .BankDepth(BankDepth)
  ) u_corner_turn (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write),
      .write_addr_i   (write_addr),
      .write_data_i   (write_data),
      .write_release_i(write_release),
      .write_ready_o  (write_ready),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .m_valid_o      (m_valid),
      .m_ready_i      (m_ready_i),
      .m_beat_o       (m_beat)
  );

  FormalAddrInBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!write || (32'(write_addr) < BankDepth)));

`ifdef CFI_FORMAL_DATA
  // write ordering seen in the data: every sample of a block read carries the tag of the block
  // released in that place, so no dropped or stale data and no block out of order reaches the output
  assign beat_tag = TagW'(m_beat.iq);
  assign expected_tag = m_beat.mark.block_first ? released_tag_q[released_rd_q] : block_tag_q;

  FormalBlockData :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!m_valid || (beat_tag == expected_tag)));
  FormalNoBlockUnreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!m_valid || !m_beat.mark.block_first || (released_count_q != '0)));
  FormalTagRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_count_q <= 3'(ReleasedDepth)));

  // the depth of the data task reaches a third block read back to back with the second
  FormalSecondBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (m_valid && m_ready_i && m_beat.mark.block_last && (read_blocks_q == TagW'(2))));
  FormalThirdBlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  (m_valid && m_ready_i && m_beat.mark.block_last && (read_blocks_q == TagW'(3))));
`else
  assign beat_tag = '0;
  assign expected_tag = '0;
`endif

endmodule
