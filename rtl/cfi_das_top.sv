`include "cfi_assert.svh"

module cfi_das_top
  import cfi_das_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // channel data in
    input  logic                s_axis_tvalid_i,
    output logic                s_axis_tready_o,
    input  logic [       127:0] s_axis_tdata_i,
    input  logic [TuserInW-1:0] s_axis_tuser_i,

    // beamformed lines out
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

  localparam int unsigned FanoutCopies = 4;
  localparam int unsigned LanesPerCopy = Lanes / FanoutCopies;

  // control
  logic enable;
  cfi_das_cfg_t active_cfg;
  cfi_das_cfg_t pending_cfg;
  logic commit_pending;
  logic commit_apply;

  // firing events
  logic firing_open;
  logic firing_start;
  logic firing_start_page;
  logic firing_complete;
  logic firing_drop;
  logic firing_drop_page;
  logic firing_cut;
  logic firing_cut_page;
  logic stray_beat;
  logic firing_done;
  logic firing_done_page;
  logic saturated;

  // geometry pages
  cfi_das_pos_t [Pages-1:0][ChannelsMax-1:0] positions;
  logic [Pages-1:0][WindowEntries-1:0][WindowW-1:0] window;
  logic line_req;
  cfi_das_line_access_t line_access;
  logic line_ack;
  logic [ApbDataW-1:0] line_rdata;

  // ingest to line generator
  logic desc_valid;
  logic desc_ready;
  cfi_das_desc_t desc;
  logic fill_release;
  logic fill_drop;
  logic read_release;

  // datapath
  cfi_das_write_t write;
  cfi_das_issue_t issue;
  cfi_das_issue_t issue_stage_q;
  logic issue_stage_valid_q;
  cfi_das_issue_t [FanoutCopies-1:0] issue_copy_q;
  logic [FanoutCopies-1:0] issue_copy_valid_q;
  cfi_das_issue_t [FanoutCopies-1:0] issue_copy;
  cfi_das_lane_out_t [Lanes-1:0] lane_out;
  logic sum_valid;
  cfi_das_sample_t sum_sample;
  logic credit;

  cfi_das_ctrl u_ctrl (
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
      .firing_open_i      (firing_open),
      .firing_start_i     (firing_start),
      .firing_start_page_i(firing_start_page),
      .firing_complete_i  (firing_complete),
      .firing_drop_i      (firing_drop),
      .firing_drop_page_i (firing_drop_page),
      .firing_cut_i       (firing_cut),
      .firing_cut_page_i  (firing_cut_page),
      .stray_beat_i       (stray_beat),
      .firing_done_i      (firing_done),
      .firing_done_page_i (firing_done_page),
      .saturated_i        (saturated),
      .line_req_o         (line_req),
      .line_access_o      (line_access),
      .line_ack_i         (line_ack),
      .line_rdata_i       (line_rdata),
      .positions_o        (positions),
      .window_o           (window)
  );

  cfi_das_ingest u_ingest (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axis_tvalid_i    (s_axis_tvalid_i),
      .s_axis_tready_o    (s_axis_tready_o),
      .s_axis_tdata_i     (s_axis_tdata_i),
      .s_axis_tuser_i     (s_axis_tuser_i),
      .enable_i           (enable),
      .active_cfg_i       (active_cfg),
      .pending_cfg_i      (pending_cfg),
      .commit_pending_i   (commit_pending),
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

  cfi_das_linegen u_linegen (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_valid_i  (desc_valid),
      .desc_ready_o  (desc_ready),
      .desc_i        (desc),
      .fill_release_i(fill_release),
      .fill_drop_i   (fill_drop),
      .read_release_o(read_release),
      .line_req_i    (line_req),
      .line_access_i (line_access),
      .line_ack_o    (line_ack),
      .line_rdata_o  (line_rdata),
      .credit_i      (credit),
      .issue_o       (issue)
  );

  // issue fan-out, one copy for every eight lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_stage_valid_q <= 1'b0;
      issue_copy_valid_q  <= '0;
    end else begin
      issue_stage_valid_q <= issue.tag.valid;
      issue_copy_valid_q  <= {FanoutCopies{issue_stage_valid_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    issue_stage_q <= issue;
    for (int copy = 0; copy < FanoutCopies; copy++) begin
      issue_copy_q[copy] <= issue_stage_q;
    end
  end

  always_comb begin
    for (int copy = 0; copy < FanoutCopies; copy++) begin
      issue_copy[copy] = issue_copy_q[copy];
      issue_copy[copy].tag.valid = issue_copy_valid_q[copy];
    end
  end

  // lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    cfi_das_pos_t [Pages-1:0][Slots-1:0] lane_positions;

    for (genvar page = 0; page < Pages; page++) begin : gen_page
      assign lane_positions[page][0] = positions[page][lane];
      assign lane_positions[page][1] = positions[page][lane+Lanes];
    end

    cfi_das_lane u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_i     (LaneIdxW'(lane)),
        .issue_i    (issue_copy[lane/LanesPerCopy]),
        .write_i    (write),
        .positions_i(lane_positions),
        .window_i   (window),
        .out_o      (lane_out[lane])
    );
  end

  cfi_das_sum u_sum (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .tag_i   (issue_copy[0].tag),
      .lane_i  (lane_out),
      .valid_o (sum_valid),
      .sample_o(sum_sample)
  );

  cfi_das_output u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (sum_valid),
      .sample_i          (sum_sample),
      .m_axis_tvalid_o   (m_axis_tvalid_o),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (m_axis_tdata_o),
      .m_axis_tuser_o    (m_axis_tuser_o),
      .m_axis_tlast_o    (m_axis_tlast_o),
      .credit_o          (credit),
      .firing_done_o     (firing_done),
      .firing_done_page_o(firing_done_page),
      .saturated_o       (saturated)
  );

  `CFI_ASSERT_KNOWN(IssueValidKnown, issue.tag.valid)
  `CFI_ASSERT(IssueLatencyMatch, RamLatency == IssueFanout + LaneReadLatency)
  `CFI_ASSERT(CreditLoopCovered, OutQueueDepth >= CreditLoop)

`ifndef SYNTHESIS
  localparam int unsigned FiringIdW = 4;
  localparam int unsigned FlightW = 16;

  // samples between issue and port never exceed the queue, and none is taken that was not issued
  logic [FlightW-1:0] issued_q;
  logic [FlightW-1:0] taken_q;
  logic [FlightW-1:0] in_flight;
  logic sample_issue;
  logic sample_taken;

  assign sample_issue = issue.tag.valid && !issue.tag.slot;
  assign sample_taken = m_axis_tvalid_o && m_axis_tready_i;
  assign in_flight = issued_q - taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      taken_q  <= '0;
    end else begin
      issued_q <= issued_q + FlightW'(sample_issue);
      taken_q  <= taken_q + FlightW'(sample_taken);
    end
  end

  `CFI_ASSERT(FlightWithinQueue, 32'(in_flight) <= OutQueueDepth)
  `CFI_ASSERT(TakenWasIssued, sample_taken |-> in_flight != '0)

  // ram port timing: a write LaneWriteLatency after the write bus, a read RamLatency after its issue
  logic [IngestWriteDelay-1:0] bus_last_q;
  logic [FiringIdW-1:0] bus_id_q;
  logic [FiringIdW-1:0] bus_id;
  logic bus_first;
  logic [LaneWriteLatency-1:0] port_write_q;
  logic [LaneWriteLatency-1:0] port_write_half_q;
  logic [LaneWriteLatency-1:0] port_write_last_q;
  logic [FiringIdW-1:0] port_write_id_q[LaneWriteLatency];

  // the bus carries a firing's writes in order, and its first write is sample 0 of quad 0, slot 0
  assign bus_first = write.valid && (write.index == '0) && (write.quad == '0) && !write.slot;
  assign bus_id = bus_id_q + FiringIdW'(bus_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_last_q <= '0;
      bus_id_q <= '0;
      port_write_q <= '0;
    end else begin
      bus_last_q <= {bus_last_q[IngestWriteDelay-2:0], fill_release};
      bus_id_q <= bus_id;
      port_write_q <= LaneWriteLatency'({port_write_q, write.valid});
    end
  end

  always_ff @(posedge clk_i) begin
    port_write_half_q  <= LaneWriteLatency'({port_write_half_q, write.half});
    port_write_last_q  <= LaneWriteLatency'({port_write_last_q, bus_last_q[IngestWriteDelay-1]});
    port_write_id_q[0] <= bus_id;
    for (int stage = 1; stage < LaneWriteLatency; stage++) begin
      port_write_id_q[stage] <= port_write_id_q[stage-1];
    end
  end

  // firings in release order, each named by its count of firing starts that opened a firing
  logic [FiringIdW-1:0] opened_q;
  logic [FiringIdW-1:0] released_id_q[2];
  logic released_head_q;
  logic [1:0] released_count_q;
  logic [RamLatency-1:0] port_read_q;
  logic [RamLatency-1:0] port_read_half_q;
  logic [FiringIdW-1:0] port_read_id_q[RamLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
      released_head_q <= 1'b0;
      released_count_q <= '0;
      port_read_q <= '0;
    end else begin
      opened_q <= opened_q + FiringIdW'(desc_valid);
      if (fill_release) begin
        released_id_q[released_head_q^released_count_q[0]] <= opened_q + FiringIdW'(desc_valid);
      end
      released_head_q <= released_head_q ^ read_release;
      released_count_q <= released_count_q + 2'(fill_release) - 2'(read_release);
      port_read_q <= {port_read_q[RamLatency-2:0], issue.tag.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    port_read_half_q  <= {port_read_half_q[RamLatency-2:0], issue.half};
    port_read_id_q[0] <= released_id_q[released_head_q];
    for (int stage = 1; stage < RamLatency; stage++) begin
      port_read_id_q[stage] <= port_read_id_q[stage-1];
    end
  end

  // what each half holds at its ports: the firing that wrote it last, and whether its last beat landed
  logic [FiringIdW-1:0] half_id_q[2];
  logic [1:0] half_whole_q;
  logic port_write;
  logic port_write_half;
  logic port_read;
  logic port_read_half;

  assign port_write = port_write_q[LaneWriteLatency-1];
  assign port_write_half = port_write_half_q[LaneWriteLatency-1];
  assign port_read = port_read_q[RamLatency-1];
  assign port_read_half = port_read_half_q[RamLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_whole_q <= '0;
    end else if (port_write) begin
      half_whole_q[port_write_half] <= port_write_last_q[LaneWriteLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_write) begin
      half_id_q[port_write_half] <= port_write_id_q[LaneWriteLatency-1];
    end
  end

  `CFI_ASSERT(HalfIssueReleased, issue.tag.valid |-> released_count_q != '0)
  `CFI_ASSERT(HalfReleasedCount, released_count_q <= 2'd2)
  `CFI_ASSERT(HalfOneSideAtPorts, !(port_write && port_read && (port_write_half == port_read_half)))
  `CFI_ASSERT(
      HalfReadOwnFiring,
      port_read |-> half_whole_q[port_read_half] && (half_id_q[port_read_half] == port_read_id_q[RamLatency-1]))
`endif

endmodule
