`include "cfi_assert.svh"

module cfi_das_sum
  import cfi_das_pkg::*;
#(
    parameter int unsigned TagDelay = LaneLatency
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfi_das_tag_t                  tag_i,
    input  cfi_das_lane_out_t [Lanes-1:0] lane_i,
    output logic                          valid_o,
    output cfi_das_sample_t               sample_o
);

  localparam int unsigned TreeLevels = $clog2(Lanes);
  localparam int unsigned Level1W = LaneOutW + 1;
  localparam int unsigned Level2W = LaneOutW + 2;
  localparam int unsigned Level3W = LaneOutW + 3;
  localparam int unsigned Level4W = LaneOutW + 4;
  localparam int unsigned PartialW = LaneOutW + TreeLevels;
  localparam int unsigned ProductW = SumW + GainCorrW;
  localparam int unsigned GainSplit = GainCorrW / 2;
  localparam logic signed [ProductW-1:0] GainHigh = ProductW'(GainCorr >> GainSplit);
  localparam logic signed [ProductW-1:0] GainLow = ProductW'(GainCorr & ((1 << GainSplit) - 1));
  localparam int unsigned HalfShift = OutShiftBase - 1;
  localparam int unsigned CoarseW = ProductW - HalfShift;
  localparam int unsigned RoundedW = CoarseW + 1;
  localparam logic signed [RoundedW-1:0] OutMax = RoundedW'((1 << (SampleW - 1)) - 1);
  localparam logic signed [RoundedW-1:0] OutMin = -RoundedW'(1 << (SampleW - 1));

  typedef struct packed {
    logic signed [SumW-1:0] im;
    logic signed [SumW-1:0] re;
  } sum_t;

  typedef struct packed {
    logic signed [ProductW-1:0] im;
    logic signed [ProductW-1:0] re;
  } product_t;

  typedef struct packed {
    logic signed [CoarseW-1:0] im;
    logic signed [CoarseW-1:0] re;
  } coarse_t;

  typedef struct packed {
    logic first;
    logic last;
    logic group;
    logic page;
    logic [ShiftW-1:0] shift;
  } mark_t;

  // tag delay to the lane outputs
  cfi_das_tag_t tag_line_q[TagDelay];
  logic [TagDelay-1:0] tag_valid_q;
  cfi_das_tag_t lane_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[TagDelay-2:0], tag_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_line_q[0] <= tag_i;
    for (int stage = 1; stage < TagDelay; stage++) begin
      tag_line_q[stage] <= tag_line_q[stage-1];
    end
  end

  always_comb begin
    lane_tag = tag_line_q[TagDelay-1];
    lane_tag.valid = tag_valid_q[TagDelay-1];
  end

  // adder tree, one level a stage
  logic signed [ Level1W-1:0] level1_re_q  [ Lanes/2];
  logic signed [ Level1W-1:0] level1_im_q  [ Lanes/2];
  logic signed [ Level2W-1:0] level2_re_q  [ Lanes/4];
  logic signed [ Level2W-1:0] level2_im_q  [ Lanes/4];
  logic signed [ Level3W-1:0] level3_re_q  [ Lanes/8];
  logic signed [ Level3W-1:0] level3_im_q  [ Lanes/8];
  logic signed [ Level4W-1:0] level4_re_q  [Lanes/16];
  logic signed [ Level4W-1:0] level4_im_q  [Lanes/16];
  logic signed [PartialW-1:0] partial_re_q;
  logic signed [PartialW-1:0] partial_im_q;

  always_ff @(posedge clk_i) begin
    for (int node = 0; node < Lanes / 2; node++) begin
      level1_re_q[node] <= Level1W'(lane_i[2*node].re) + Level1W'(lane_i[2*node+1].re);
      level1_im_q[node] <= Level1W'(lane_i[2*node].im) + Level1W'(lane_i[2*node+1].im);
    end
    for (int node = 0; node < Lanes / 4; node++) begin
      level2_re_q[node] <= Level2W'(level1_re_q[2*node]) + Level2W'(level1_re_q[2*node+1]);
      level2_im_q[node] <= Level2W'(level1_im_q[2*node]) + Level2W'(level1_im_q[2*node+1]);
    end
    for (int node = 0; node < Lanes / 8; node++) begin
      level3_re_q[node] <= Level3W'(level2_re_q[2*node]) + Level3W'(level2_re_q[2*node+1]);
      level3_im_q[node] <= Level3W'(level2_im_q[2*node]) + Level3W'(level2_im_q[2*node+1]);
    end
    for (int node = 0; node < Lanes / 16; node++) begin
      level4_re_q[node] <= Level4W'(level3_re_q[2*node]) + Level4W'(level3_re_q[2*node+1]);
      level4_im_q[node] <= Level4W'(level3_im_q[2*node]) + Level4W'(level3_im_q[2*node+1]);
    end
    partial_re_q <= PartialW'(level4_re_q[0]) + PartialW'(level4_re_q[1]);
    partial_im_q <= PartialW'(level4_im_q[0]) + PartialW'(level4_im_q[1]);
  end

  // tags beside the tree
  cfi_das_tag_t tree_tag_q[TreeLevels];
  logic [TreeLevels-1:0] tree_valid_q;
  cfi_das_tag_t partial_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[TreeLevels-2:0], lane_tag.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    tree_tag_q[0] <= lane_tag;
    for (int level = 1; level < TreeLevels; level++) begin
      tree_tag_q[level] <= tree_tag_q[level-1];
    end
  end

  always_comb begin
    partial_tag = tree_tag_q[TreeLevels-1];
    partial_tag.valid = tree_valid_q[TreeLevels-1];
  end

  // slot pairing: slot 0 of a paired sample is held one cycle and added to slot 1
  logic signed [PartialW-1:0] held_re_q;
  logic signed [PartialW-1:0] held_im_q;
  logic held_valid_q;
  logic held_first_q;
  logic held_last_q;
  logic pair_second;
  logic pair_out;

  assign pair_second = partial_tag.paired && partial_tag.slot;
  assign pair_out = partial_tag.valid && (!partial_tag.paired || partial_tag.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= partial_tag.valid && partial_tag.paired && !partial_tag.slot;
    end
  end

  always_ff @(posedge clk_i) begin
    held_re_q <= partial_re_q;
    held_im_q <= partial_im_q;
    held_first_q <= partial_tag.first;
    held_last_q <= partial_tag.last;
  end

  sum_t  sum_q;
  mark_t sum_mark_q;
  logic  sum_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= pair_out;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_second) begin
      sum_q.re <= SumW'(partial_re_q) + SumW'(held_re_q);
      sum_q.im <= SumW'(partial_im_q) + SumW'(held_im_q);
    end else begin
      sum_q.re <= SumW'(partial_re_q);
      sum_q.im <= SumW'(partial_im_q);
    end
    sum_mark_q.first <= partial_tag.first || (pair_second && held_first_q);
    sum_mark_q.last  <= partial_tag.last || (pair_second && held_last_q);
    sum_mark_q.group <= partial_tag.group;
    sum_mark_q.page  <= partial_tag.page;
    sum_mark_q.shift <= partial_tag.shift;
  end

  // gain correction, the constant split in two halves
  product_t high_q;
  product_t low_q;
  product_t product_q;
  coarse_t coarse_q;
  mark_t [2:0] scale_mark_q;
  logic [2:0] scale_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[1:0], sum_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    high_q.re <= ProductW'(sum_q.re) * GainHigh;
    high_q.im <= ProductW'(sum_q.im) * GainHigh;
    low_q.re <= ProductW'(sum_q.re) * GainLow;
    low_q.im <= ProductW'(sum_q.im) * GainLow;

    product_q.re <= (high_q.re <<< GainSplit) + low_q.re;
    product_q.im <= (high_q.im <<< GainSplit) + low_q.im;

    coarse_q.re <= CoarseW'((product_q.re >>> HalfShift) >>> scale_mark_q[1].shift);
    coarse_q.im <= CoarseW'((product_q.im >>> HalfShift) >>> scale_mark_q[1].shift);

    scale_mark_q <= {scale_mark_q[1:0], sum_mark_q};
  end

  // round half up and saturate: (x + 2^(k-1)) >> k is ((x >> (k-1)) + 1) >> 1
  logic signed [RoundedW-1:0] rounded_re;
  logic signed [RoundedW-1:0] rounded_im;
  logic saturate_re;
  logic saturate_im;

  assign rounded_re  = (RoundedW'(coarse_q.re) + RoundedW'(1)) >>> 1;
  assign rounded_im  = (RoundedW'(coarse_q.im) + RoundedW'(1)) >>> 1;
  assign saturate_re = (rounded_re > OutMax) || (rounded_re < OutMin);
  assign saturate_im = (rounded_im > OutMax) || (rounded_im < OutMin);

  function automatic logic [SampleW-1:0] clamp(logic signed [RoundedW-1:0] value);
    if (value > OutMax) begin
      return OutMax[SampleW-1:0];
    end
    if (value < OutMin) begin
      return OutMin[SampleW-1:0];
    end
    return value[SampleW-1:0];
  endfunction

  cfi_das_sample_t sample_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= scale_valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q.first <= scale_mark_q[2].first;
    sample_q.last <= scale_mark_q[2].last;
    sample_q.group <= scale_mark_q[2].group;
    sample_q.page <= scale_mark_q[2].page;
    sample_q.saturated <= saturate_re || saturate_im;
    sample_q.iq.i <= clamp(rounded_re);
    sample_q.iq.q <= clamp(rounded_im);
  end

  assign valid_o  = valid_q;
  assign sample_o = sample_q;

  logic unused_tag;
  assign unused_tag = ^{tag_line_q[TagDelay-1].valid, tree_tag_q[TreeLevels-1].valid};

  // pairing rules
  `CFI_ASSERT_KNOWN(SumTagValidKnown, tag_i.valid)
  `CFI_ASSERT(SumTagKnown, tag_i.valid |-> !$isunknown(tag_i))
  `CFI_ASSERT(SumSlotOnlyPaired, tag_i.valid && !tag_i.paired |-> !tag_i.slot)
  `CFI_ASSERT(
      SumPairAdjacent,
      tag_i.valid && tag_i.paired && !tag_i.slot |=> tag_i.valid && tag_i.paired && tag_i.slot)
  `CFI_ASSERT(SumPairComplete, partial_tag.valid && pair_second |-> held_valid_q)
  `CFI_ASSERT(SumLaneKnown, partial_tag.valid |-> !$isunknown({partial_re_q, partial_im_q}))
  `CFI_ASSERT(SumOutKnown, valid_o |-> !$isunknown(sample_o))

`ifdef FORMAL
  // the pairing rules in the one-expression form that the proof flow reads
  FormalSlotOnlyPaired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!tag_i.valid || tag_i.paired || !tag_i.slot));
  FormalPairComplete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(partial_tag.valid && pair_second) || held_valid_q));
  FormalPairAdjacent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!held_valid_q || (partial_tag.valid && pair_second)));
`endif

endmodule
