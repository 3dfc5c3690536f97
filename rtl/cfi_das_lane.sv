`include "cfi_assert.svh"

module cfi_das_lane
  import cfi_das_pkg::*;
(
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic              [LaneIdxW-1:0]                                 lane_i,
    input  cfi_das_issue_t                                                   issue_i,
    input  cfi_das_write_t                                                   write_i,
    input  cfi_das_pos_t      [   Pages-1:0][        Slots-1:0]              positions_i,
    input  logic              [   Pages-1:0][WindowEntries-1:0][WindowW-1:0] window_i,
    output cfi_das_lane_out_t                                                out_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned WordW = 2 * SampleW;
  localparam int unsigned WordIdxW = BufferAddrW - 1;
  localparam int unsigned MemberW = LaneIdxW - QuadIdxW;

  // stage of each result, counted from the issue
  localparam int unsigned ApodLatency = 7;
  localparam int unsigned RotateLatency = 4 + CordicIters / 2;
  localparam int unsigned TauStage = LaneReadLatency - 1;
  localparam int unsigned DataStage = LaneReadLatency + 1;
  localparam int unsigned RotateStage = DataStage + RotateLatency;
  localparam int unsigned WeightStage = RotateStage + 1;
  localparam int unsigned OutStage = WeightStage + 1;

  localparam int unsigned SplitW = 13;
  localparam int unsigned HighW = CordicW - SplitW;
  localparam int unsigned PartHighW = HighW + WeightW + 1;
  localparam int unsigned PartLowW = SplitW + WeightW;
  localparam int unsigned ProductW = CordicW + WeightW + 1;
  localparam int unsigned RoundBits = 16;

  logic [QuadIdxW-1:0] quad;
  logic [MemberW-1:0] member;
  cfi_das_pos_t element;
  logic enable;

  // delay and read
  logic tau_valid;
  logic signed [TauW-1:0] tau;
  logic read_valid;
  logic read;
  logic read_half;
  logic read_parity;
  logic [BufferAddrW-1:0] read_even_addr;
  logic [BufferAddrW-1:0] read_odd_addr;

  // write bus, one cycle to the ports
  logic write_valid_q;
  logic write_half_q;
  logic write_parity_q;
  logic [BufferAddrW-1:0] write_addr_q;
  cfi_das_iq_t write_data_q;

  // buffers, indexed half then parity
  logic [Halves-1:0][1:0] ram_req;
  logic [Halves-1:0][1:0] ram_we;
  logic [Halves-1:0][1:0][BufferAddrW-1:0] ram_addr;
  logic [Halves-1:0][1:0][WordW-1:0] ram_rdata;

  logic data_half_q;
  logic data_parity_q;
  cfi_das_iq_t even_word;
  cfi_das_iq_t odd_word;
  cfi_das_iq_t sample;
  cfi_das_iq_t next;

  // values carried beside the pipeline
  logic [RhoW-1:0] rho_q[1:DataStage];
  logic [PhaseW-1:0] psi_q[1:DataStage];
  logic signed [TauW-1:0] tau_q[TauStage+1:DataStage];
  logic keep_q[LaneReadLatency+1:WeightStage];
  logic [WeightW-1:0] weight;
  logic aperture;
  logic [WeightW-1:0] weight_q[ApodLatency+1:RotateStage];
  logic aperture_q[ApodLatency+1:WeightStage];

  // rotation and weight
  logic signed [CordicW-1:0] rotated_re;
  logic signed [CordicW-1:0] rotated_im;
  logic signed [PartHighW-1:0] high_re_q;
  logic signed [PartHighW-1:0] high_im_q;
  logic [PartLowW-1:0] low_re_q;
  logic [PartLowW-1:0] low_im_q;
  logic signed [ProductW-1:0] product_re;
  logic signed [ProductW-1:0] product_im;
  cfi_das_lane_out_t out_q;

  // quad and member of this lane's channels, element and mask bit of the issued slot
  assign quad = lane_i[LaneIdxW-1:MemberW];
  assign member = lane_i[MemberW-1:0];
  assign element = positions_i[issue_i.tag.page][issue_i.tag.slot];
  assign enable = issue_i.mask[{issue_i.tag.slot, lane_i}];

  cfi_das_lane_delay u_delay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (issue_i.tag.valid),
      .enable_i        (enable),
      .half_i          (issue_i.half),
      .slot_i          (issue_i.tag.slot),
      .samples_i       (issue_i.samples),
      .focal_x_i       (issue_i.x),
      .focal_z_i       (issue_i.z),
      .transmit_i      (issue_i.t),
      .element_x_i     (element.x),
      .element_z_i     (element.z),
      .tau_valid_o     (tau_valid),
      .tau_o           (tau),
      .read_valid_o    (read_valid),
      .read_o          (read),
      .read_half_o     (read_half),
      .read_parity_o   (read_parity),
      .read_even_addr_o(read_even_addr),
      .read_odd_addr_o (read_odd_addr)
  );

  cfi_das_lane_apod u_apod (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (issue_i.tag.valid),
      .page_i       (issue_i.tag.page),
      .element_s_i  (element.s),
      .center_i     (issue_i.a),
      .half_width_i (issue_i.half_width),
      .recip_i      (issue_i.recip),
      .recip_shift_i(issue_i.recip_shift),
      .window_i     (window_i),
      .weight_o     (weight),
      .aperture_o   (aperture)
  );

  // write bus of this lane's quad
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_i.valid && (write_i.quad == quad);
    end
  end

  always_ff @(posedge clk_i) begin
    write_half_q   <= write_i.half;
    write_parity_q <= write_i.index[0];
    write_addr_q   <= {write_i.slot, write_i.index[WordIdxW:1]};
    write_data_q   <= write_i.data[member];
  end

  // buffer ports, the write wins the address mux
  for (genvar half = 0; half < Halves; half++) begin : gen_half
    for (genvar parity = 0; parity < 2; parity++) begin : gen_parity
      logic ram_read;
      logic ram_write;

      assign ram_read = read && (read_half == 1'(half));
      assign ram_write = write_valid_q && (write_half_q == 1'(half)) && (write_parity_q == 1'(parity));
      assign ram_req[half][parity] = ram_read || ram_write;
      assign ram_we[half][parity] = ram_write;
      assign ram_addr[half][parity] = ram_write ? write_addr_q
          : (parity == 0) ? read_even_addr : read_odd_addr;

      cfi_sram_1p #(
          .Depth(BufferWords),
          .Width(WordW)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (ram_req[half][parity]),
          .we_i   (ram_we[half][parity]),
          .addr_i (ram_addr[half][parity]),
          .wdata_i(write_data_q),
          .rdata_o(ram_rdata[half][parity])
      );

      `CFI_ASSERT(RamReadWriteApart, !(ram_read && ram_write))
    end
  end

  // samples n0 and n0 + 1 from the two parity words
  always_ff @(posedge clk_i) begin
    data_half_q   <= read_half;
    data_parity_q <= read_parity;
  end

  assign even_word = ram_rdata[data_half_q][0];
  assign odd_word = ram_rdata[data_half_q][1];
  assign sample = data_parity_q ? odd_word : even_word;
  assign next = data_parity_q ? even_word : odd_word;

  // phase inputs and read position to the rotation
  always_ff @(posedge clk_i) begin
    rho_q[1] <= issue_i.rho;
    psi_q[1] <= issue_i.psi;
    for (int unsigned stage = 2; stage <= DataStage; stage++) begin
      rho_q[stage] <= rho_q[stage-1];
      psi_q[stage] <= psi_q[stage-1];
    end
    tau_q[TauStage+1] <= tau;
    for (int unsigned stage = TauStage + 2; stage <= DataStage; stage++) begin
      tau_q[stage] <= tau_q[stage-1];
    end
  end

  cfi_das_lane_rotate u_rotate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (keep_q[DataStage]),
      .tau_i   (tau_q[DataStage]),
      .rho_i   (rho_q[DataStage]),
      .psi_i   (psi_q[DataStage]),
      .sample_i(sample),
      .next_i  (next),
      .re_o    (rotated_re),
      .im_o    (rotated_im)
  );

  // keep flags and weight, carried to the weight multiply
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = LaneReadLatency + 1; stage <= WeightStage; stage++) begin
        keep_q[stage] <= 1'b0;
      end
    end else begin
      keep_q[LaneReadLatency+1] <= read;
      for (int unsigned stage = LaneReadLatency + 2; stage <= WeightStage; stage++) begin
        keep_q[stage] <= keep_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    weight_q[ApodLatency+1]   <= weight;
    aperture_q[ApodLatency+1] <= aperture;
    for (int unsigned stage = ApodLatency + 2; stage <= RotateStage; stage++) begin
      weight_q[stage] <= weight_q[stage-1];
    end
    for (int unsigned stage = ApodLatency + 2; stage <= WeightStage; stage++) begin
      aperture_q[stage] <= aperture_q[stage-1];
    end
  end

  // weight multiply in two halves of the rotated part
  always_ff @(posedge clk_i) begin
    high_re_q <= $signed(rotated_re[CordicW-1:SplitW]) * $signed({1'b0, weight_q[RotateStage]});
    high_im_q <= $signed(rotated_im[CordicW-1:SplitW]) * $signed({1'b0, weight_q[RotateStage]});
    low_re_q  <= rotated_re[SplitW-1:0] * weight_q[RotateStage];
    low_im_q  <= rotated_im[SplitW-1:0] * weight_q[RotateStage];
  end

  assign product_re = (ProductW'(high_re_q) <<< SplitW) + $signed(
      ProductW'(low_re_q)
  ) + $signed(
      ProductW'(1 << (RoundBits - 1))
  );
  assign product_im = (ProductW'(high_im_q) <<< SplitW) + $signed(
      ProductW'(low_im_q)
  ) + $signed(
      ProductW'(1 << (RoundBits - 1))
  );

  // the zero select must stay a select, so that an unknown read word of a dropped channel never leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (keep_q[WeightStage] && aperture_q[WeightStage]) begin
      out_q.re <= LaneOutW'(product_re >>> RoundBits);
      out_q.im <= LaneOutW'(product_im >>> RoundBits);
    end else begin
      out_q <= '0;
    end
  end

  assign out_o = out_q;

  logic unused_issue;
  assign unused_issue = ^{
    issue_i.tag.first,
    issue_i.tag.last,
    issue_i.tag.group,
    issue_i.tag.paired,
    issue_i.tag.shift
  };

  `CFI_ASSERT(LaneLatencyMatch, LaneLatency == OutStage)
  `CFI_ASSERT(MemberWidthMatch, (1 << MemberW) == BeatChannels)
  `CFI_ASSERT(TauKnown, tau_valid |-> !$isunknown(tau))
  `CFI_ASSERT(WriteAvoidsReadHalf, !(read_valid && write_valid_q && (write_half_q == read_half)))
  `CFI_ASSERT_KNOWN(OutKnown, out_o)

endmodule
