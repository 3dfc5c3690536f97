`include "cfi_assert.svh"

module cfi_das_lane_delay
  import cfi_das_pkg::*;
#(
    localparam int unsigned TauLatency = LaneReadLatency - 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic                          enable_i,
    input  logic                          half_i,
    input  logic                          slot_i,
    input  logic        [   SamplesW-1:0] samples_i,
    input  logic signed [     CoordW-1:0] focal_x_i,
    input  logic signed [     CoordW-1:0] focal_z_i,
    input  logic signed [     CoordW-1:0] transmit_i,
    input  logic signed [     CoordW-1:0] element_x_i,
    input  logic signed [     CoordW-1:0] element_z_i,
    output logic                          tau_valid_o,
    output logic signed [       TauW-1:0] tau_o,
    output logic                          read_valid_o,
    output logic                          read_o,
    output logic                          read_half_o,
    output logic                          read_parity_o,
    output logic        [BufferAddrW-1:0] read_even_addr_o,
    output logic        [BufferAddrW-1:0] read_odd_addr_o
);

  localparam int unsigned MagW = CoordW;
  localparam int unsigned SplitW = MagW / 2;
  localparam int unsigned PartW = 2 * SplitW;
  localparam int unsigned RecordW = TauW - TauFrac;
  localparam int unsigned WordIdxW = BufferAddrW - 1;

  // stage numbers of the sum of squares and the root
  localparam int unsigned SquareStage = 4;
  localparam int unsigned SqrtLatency = (SumSquareW + 5) / 4;
  localparam int unsigned RootStage = SquareStage + SqrtLatency;
  localparam int unsigned RootOutW = 2 * SqrtLatency;

  typedef struct packed {
    logic signed [CoordW-1:0] transmit;
    logic [SamplesW-1:0] limit;
    logic half;
    logic slot;
    logic enable;
  } side_t;

  typedef struct packed {
    logic [PartW-1:0] high;
    logic [PartW-1:0] middle;
    logic [PartW-1:0] low;
  } partial_t;

  logic [TauLatency:1] valid_q;
  side_t side_q[1:TauLatency];

  logic [MagW-1:0] mag_x_q;
  logic [MagW-1:0] mag_z_q;
  partial_t part_x_q;
  partial_t part_z_q;
  logic [SquareW-1:0] square_x_q;
  logic [SquareW-1:0] square_z_q;
  logic [SumSquareW-1:0] sum_q;
  logic [RootOutW-1:0] root;
  logic signed [TauW-1:0] tau_q;

  logic read_valid_q;
  logic read_q;
  logic read_half_q;
  logic read_parity_q;
  logic [BufferAddrW-1:0] read_even_addr_q;
  logic [BufferAddrW-1:0] read_odd_addr_q;

  logic signed [CoordW:0] diff_x;
  logic signed [CoordW:0] diff_z;
  logic [MagW-1:0] back_x;
  logic [MagW-1:0] back_z;
  logic [RecordW-1:0] sample_index;
  logic [WordIdxW-1:0] even_word;
  logic in_record;

  function automatic partial_t split_square(logic [MagW-1:0] value);
    partial_t part;
    part.high = value[MagW-1:SplitW] * value[MagW-1:SplitW];
    part.middle = value[MagW-1:SplitW] * value[SplitW-1:0];
    part.low = value[SplitW-1:0] * value[SplitW-1:0];
    return part;
  endfunction

  function automatic logic [SquareW-1:0] join_square(partial_t part);
    return {part.high, part.low} + (SquareW'(part.middle) << (SplitW + 1));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      read_valid_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[TauLatency-1:1], valid_i};
      read_valid_q <= valid_q[TauLatency];
      read_q <= valid_q[TauLatency] && side_q[TauLatency].enable && in_record;
    end
  end

  // side fields
  always_ff @(posedge clk_i) begin
    side_q[1].transmit <= transmit_i;
    side_q[1].limit <= samples_i - SamplesW'(2);
    side_q[1].half <= half_i;
    side_q[1].slot <= slot_i;
    side_q[1].enable <= enable_i;
    for (int unsigned stage = 2; stage <= TauLatency; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // magnitudes of the differences, both signs formed side by side
  assign diff_x = (CoordW + 1)'(focal_x_i) - (CoordW + 1)'(element_x_i);
  assign diff_z = (CoordW + 1)'(focal_z_i) - (CoordW + 1)'(element_z_i);
  assign back_x = element_x_i - focal_x_i;
  assign back_z = element_z_i - focal_z_i;

  always_ff @(posedge clk_i) begin
    mag_x_q <= diff_x[CoordW] ? back_x : MagW'(diff_x);
    mag_z_q <= diff_z[CoordW] ? back_z : MagW'(diff_z);
  end

  // exact squares and their sum
  always_ff @(posedge clk_i) begin
    part_x_q <= split_square(mag_x_q);
    part_z_q <= split_square(mag_z_q);
    square_x_q <= join_square(part_x_q);
    square_z_q <= join_square(part_z_q);
    sum_q <= SumSquareW'(square_x_q) + SumSquareW'(square_z_q);
  end

  cfi_das_lane_sqrt #(
      .InW(SumSquareW)
  ) u_sqrt (
      .clk_i   (clk_i),
      .square_i(sum_q),
      .root_o  (root)
  );

  // read position, the root rounded to nearest through the carry in
  always_ff @(posedge clk_i) begin
    tau_q <= TauW'(side_q[RootStage].transmit) + TauW'(root[RootOutW-1:1]) + TauW'(root[0]);
  end

  // record check and the two parity words
  assign sample_index = tau_q[TauW-1:TauFrac];
  assign in_record = !tau_q[TauW-1] && (sample_index <= RecordW'(side_q[TauLatency].limit));
  assign even_word = sample_index[WordIdxW:1] + WordIdxW'(sample_index[0]);

  always_ff @(posedge clk_i) begin
    read_half_q <= side_q[TauLatency].half;
    read_parity_q <= sample_index[0];
    read_even_addr_q <= {side_q[TauLatency].slot, even_word};
    read_odd_addr_q <= {side_q[TauLatency].slot, sample_index[WordIdxW:1]};
  end

  assign tau_valid_o = valid_q[TauLatency];
  assign tau_o = tau_q;
  assign read_valid_o = read_valid_q;
  assign read_o = read_q;
  assign read_half_o = read_half_q;
  assign read_parity_o = read_parity_q;
  assign read_even_addr_o = read_even_addr_q;
  assign read_odd_addr_o = read_odd_addr_q;

  `CFI_ASSERT(DelayStagesMatch, TauLatency == RootStage + 1)

endmodule
