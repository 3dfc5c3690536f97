module cfi_das_halves_formal
  import cfi_das_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 s_axis_tvalid_i,
    input logic                                 start_i,
    input logic                                 group_i,
    input logic                 [LineAddrW-1:0] first_line_i,
    input logic                                 enable_i,
    input logic                 [          1:0] shape_i,
    input logic                                 line_req_i,
    input cfi_das_line_access_t                 line_access_i,
    input logic                                 credit_i
);

  localparam int unsigned Shapes = 4;
  localparam int unsigned IdW = 3;
  localparam int unsigned Halves = 2;
  localparam logic [ChannelsW-1:0] ShapeChannels[Shapes] = '{7'd4, 7'd8, 7'd36, 7'd4};
  localparam logic [SamplesW-1:0] ShapeSamples[Shapes] = '{12'd2, 12'd1, 12'd1, 12'd3};
  localparam logic [LinesW-1:0] ShapeLines[Shapes] = '{5'd1, 5'd2, 5'd1, 5'd1};
  localparam logic [DepthW-1:0] ShapeDepth[Shapes] = '{12'd2, 12'd1, 12'd2, 12'd1};

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // line table accesses come at least three cycles apart, as the register window makes them
  logic [1:0] line_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_gap_q <= '0;
    end else begin
      line_gap_q <= {line_gap_q[0], line_req_i};
    end
  end

  always_comb begin
    if (line_gap_q != '0) begin
      assume (!line_req_i);
    end
  end

  // configuration: one of four small shapes, captured by the ingest at each firing start
  cfi_das_cfg_t active_cfg;

  always_comb begin
    active_cfg = CfgReset;
    active_cfg.channels = ShapeChannels[shape_i];
    active_cfg.samples = ShapeSamples[shape_i];
    active_cfg.lines = ShapeLines[shape_i];
    active_cfg.depth = ShapeDepth[shape_i];
  end

  logic [TuserInW-1:0] tuser;

  assign tuser = {first_line_i, group_i, start_i};

  logic s_axis_tready;
  logic commit_apply;
  logic firing_open;
  logic firing_start;
  logic firing_start_page;
  logic firing_complete;
  logic firing_drop;
  logic firing_drop_page;
  logic firing_cut;
  logic firing_cut_page;
  logic stray_beat;
  cfi_das_write_t write;
  logic desc_valid;
  logic desc_ready;
  cfi_das_desc_t desc;
  logic fill_release;
  logic fill_drop;
  logic read_release;
  logic line_ack;
  logic [ApbDataW-1:0] line_rdata;
  cfi_das_issue_t issue;

  cfi_das_ingest u_ingest (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axis_tvalid_i    (s_axis_tvalid_i),
      .s_axis_tready_o    (s_axis_tready),
      .s_axis_tdata_i     ('0),
      .s_axis_tuser_i     (tuser),
      .enable_i           (enable_i),
      .active_cfg_i       (active_cfg),
      .pending_cfg_i      (active_cfg),
      .commit_pending_i   (1'b0),
      .commit_apply_o     (commit_apply),
      .firing_open_o      (firing_open),
      .firing_start_o     (firing_start),
      .firing_start_page_o(firing_start_page),
      .firing_complete_o  (firing_complete),
      .firing_drop_o      (firing_drop),
      .firing_drop_page_o (firing_drop_page),
      .firing_cut_o       (firing_cut),
      .firing_cut_page_o  (firing_cut_page),
      .stray_beat_o       (stray_beat),
      .write_o            (write),
      .desc_valid_o       (desc_valid),
      .desc_ready_i       (desc_ready),
      .desc_o             (desc),
      .fill_release_o     (fill_release),
      .fill_drop_o        (fill_drop),
      .read_release_i     (read_release)
  );

  // credits come back only for samples issued
  logic [OutQueueCountW-1:0] outstanding_q;
  logic credit;
  logic issue_first;

  assign credit = credit_i && (outstanding_q != '0);
  assign issue_first = issue.tag.valid && !issue.tag.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutQueueCountW'(issue_first) - OutQueueCountW'(credit);
    end
  end

  cfi_das_linegen u_linegen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_valid_i  (desc_valid),
      .desc_ready_o  (desc_ready),
      .desc_i        (desc),
      .fill_release_i(fill_release),
      .fill_drop_i   (fill_drop),
      .read_release_o(read_release),
      .line_req_i    (line_req_i),
      .line_access_i (line_access_i),
      .line_ack_o    (line_ack),
      .line_rdata_o  (line_rdata),
      .credit_i      (credit),
      .issue_o       (issue)
  );

  // firing names: every firing start that opens a firing gets the next one
  logic [IdW-1:0] next_id_q;
  logic [IdW-1:0] fill_id_q;
  logic [IdW-1:0] write_id;
  logic accept_write;

  assign accept_write = u_ingest.write_now;
  assign write_id = desc_valid ? next_id_q : fill_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q <= '0;
      fill_id_q <= '0;
    end else if (desc_valid) begin
      next_id_q <= next_id_q + 1'b1;
      fill_id_q <= next_id_q;
    end
  end

  // complete firings in release order; the head is the firing being read
  logic [IdW-1:0] released_q[Halves];
  logic released_head_q;
  logic [1:0] released_count_q;
  logic [IdW-1:0] read_id;

  assign read_id = released_q[released_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_head_q <= 1'b0;
      released_count_q <= '0;
      released_q <= '{default: '0};
    end else begin
      if (fill_release) begin
        released_q[released_head_q^released_count_q[0]] <= fill_id_q;
      end
      released_head_q  <= released_head_q ^ read_release;
      released_count_q <= released_count_q + 2'(fill_release) - 2'(read_release);
    end
  end

  // A write reaches the buffer ports RamLatency cycles after its acceptance and a read RamLatency cycles after
  // its issue, so both sides meet the ports in the order of acceptance and issue, and the checks below are
  // made at acceptance and issue. The write bus itself is checked against that latency.
  logic [IngestWriteDelay-1:0] accept_valid_q;
  logic [IngestWriteDelay-1:0] accept_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_valid_q <= '0;
    end else begin
      accept_valid_q <= {accept_valid_q[IngestWriteDelay-2:0], accept_write};
    end
  end

  always_ff @(posedge clk_i) begin
    accept_half_q <= {accept_half_q[IngestWriteDelay-2:0], u_ingest.write_half_q};
  end

  logic write_half;
  logic read;
  logic read_half;

  assign write_half = u_ingest.write_half_q;
  assign read = issue.tag.valid;
  assign read_half = issue.half;

  // what each half holds: the firing that wrote it last, and whether it wrote its last beat
  logic [IdW-1:0] content_id_q[Halves];
  logic [Halves-1:0] content_whole_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      content_id_q <= '{default: '0};
      content_whole_q <= '0;
    end else if (accept_write) begin
      content_id_q[write_half] <= write_id;
      content_whole_q[write_half] <= fill_release;
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{s_axis_tready, commit_apply, firing_open, firing_start, firing_start_page,
                            firing_complete, firing_drop, firing_drop_page, firing_cut, firing_cut_page,
                            stray_beat, line_ack, line_rdata, issue, desc};

  // the write bus carries each accepted beat IngestWriteDelay cycles later, which puts it at the buffer ports
  // RamLatency cycles after acceptance
  HalvesWriteTiming :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((write.valid == accept_valid_q[IngestWriteDelay-1])
       && (!write.valid || (write.half == accept_half_q[IngestWriteDelay-1]))
       && (IngestWriteDelay + LaneWriteLatency == RamLatency)));

  // writes and reads never meet on one half
  HalvesOneSide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(accept_write && read && (write_half == read_half))));

  // a read sees only the whole record of the firing it belongs to
  HalvesReadOwnFiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!read || (content_whole_q[read_half] && (content_id_q[read_half] == read_id))));

  // a firing is issued only after it was released, and released halves never exceed two
  HalvesIssueReleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!issue.tag.valid || (released_count_q != '0)));
  HalvesReleasedCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released_count_q <= 2'd2));

  // reach: the third firing writes a half handed back by the reader while the other half is read, and is
  // then read from it
  HalvesReachHandover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (accept_write && (write_id == IdW'(2)) && read));
  HalvesReachReuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (read && (read_id == IdW'(2))));

endmodule
