`include "cfi_assert.svh"

// projection pass datapath
module cfi_wf_proj
  import cfi_pkg::*;
#(
    parameter int unsigned BufferSlotW = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 valid_i,
    input  logic                                 first_i,
    input  logic                                 last_i,
    input  logic    [BufferSlotW-1:0]            slot_i,
    input  logic    [     OrderW-1:0]            order_i,
    input  cfi_iq_t                              x_i,
    input  logic    [   CoefRowW-1:0]            coef_i,
    output logic                                 done_o,
    output logic    [BufferSlotW-1:0]            done_slot_o,
    output logic    [   BasisMax-1:0][ProjW-1:0] c_i_o,
    output logic    [   BasisMax-1:0][ProjW-1:0] c_q_o
);

  localparam int unsigned ChunkW = 8;
  localparam int unsigned SplitAt = 24;
  localparam int unsigned Chunks = (CoefW + ChunkW - 1) / ChunkW;
  localparam int unsigned LowW = SplitAt + $clog2(Chunks);
  localparam int unsigned HighW = SampleW + CoefW - SplitAt + $clog2(Chunks);
  localparam int unsigned AccLowW = LowW + EnsIdxW;
  localparam int unsigned AccHighW = HighW + EnsIdxW;
  localparam int unsigned RoundShift = CoefFrac - ProjFrac;
  localparam int unsigned JoinW = AccHighW + SplitAt - RoundShift;
  localparam logic [AccLowW-1:0] RoundHalf = AccLowW'(1) << (RoundShift - 1);
  localparam logic signed [JoinW-1:0] ProjMax = (JoinW'(1) <<< (ProjW - 1)) - 1;
  localparam logic signed [JoinW-1:0] ProjMin = -(JoinW'(1) <<< (ProjW - 1));
  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic first;
    logic last;
    logic [BufferSlotW-1:0] slot;
    logic [OrderW-1:0] order;
  } meta_t;

  logic [Stages:0] valid_q;
  meta_t meta_q[Stages+1];
  cfi_iq_t x_q;
  logic [CoefRowW-1:0] coef_q;

  logic [LowW-1:0] low_i[BasisMax];
  logic [LowW-1:0] low_q[BasisMax];
  logic signed [HighW-1:0] high_i[BasisMax];
  logic signed [HighW-1:0] high_q[BasisMax];
  logic [AccLowW-1:0] acc_low_i_q[BasisMax];
  logic [AccLowW-1:0] acc_low_q_q[BasisMax];
  logic signed [AccHighW-1:0] acc_high_i_q[BasisMax];
  logic signed [AccHighW-1:0] acc_high_q_q[BasisMax];

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= '{first: first_i, last: last_i, slot: slot_i, order: order_i};
    for (int stage = 1; stage <= Stages; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
    x_q <= x_i;
    coef_q <= coef_i;
  end

  // ten products
  for (genvar k = 0; k < BasisMax; k++) begin : gen_basis
    cfi_wf_mult #(
        .WidthA (SampleW),
        .WidthB (CoefW),
        .ChunkW (ChunkW),
        .SplitAt(SplitAt)
    ) u_mult_i (
        .clk_i (clk_i),
        .a_i   (x_q.i),
        .b_i   (coef_q[CoefW*k+:CoefW]),
        .low_o (low_i[k]),
        .high_o(high_i[k])
    );

    cfi_wf_mult #(
        .WidthA (SampleW),
        .WidthB (CoefW),
        .ChunkW (ChunkW),
        .SplitAt(SplitAt)
    ) u_mult_q (
        .clk_i (clk_i),
        .a_i   (x_q.q),
        .b_i   (coef_q[CoefW*k+:CoefW]),
        .low_o (low_q[k]),
        .high_o(high_q[k])
    );
  end

  // accumulate both halves, the low half seeded with the rounding half
  always_ff @(posedge clk_i) begin
    if (valid_q[Stages-1]) begin
      for (int k = 0; k < BasisMax; k++) begin
        acc_low_i_q[k] <= (meta_q[Stages-1].first ? RoundHalf : acc_low_i_q[k]) + AccLowW'(low_i[k]);
        acc_low_q_q[k] <= (meta_q[Stages-1].first ? RoundHalf : acc_low_q_q[k]) + AccLowW'(low_q[k]);
        acc_high_i_q[k] <= (meta_q[Stages-1].first ? '0 : acc_high_i_q[k]) + AccHighW'(high_i[k]);
        acc_high_q_q[k] <= (meta_q[Stages-1].first ? '0 : acc_high_q_q[k]) + AccHighW'(high_q[k]);
      end
    end
  end

  // floor((P + 2^13) / 2^14) from the two halves, saturation, unused vectors forced to zero
  logic signed [JoinW-1:0] joined_i[BasisMax];
  logic signed [JoinW-1:0] joined_q[BasisMax];

  always_comb begin
    for (int k = 0; k < BasisMax; k++) begin
      joined_i[k] = (JoinW'(acc_high_i_q[k]) <<< (SplitAt - RoundShift))
                    + JoinW'(acc_low_i_q[k][AccLowW-1:RoundShift]);
      joined_q[k] = (JoinW'(acc_high_q_q[k]) <<< (SplitAt - RoundShift))
                    + JoinW'(acc_low_q_q[k][AccLowW-1:RoundShift]);
      if (k > int'(meta_q[Stages].order)) begin
        c_i_o[k] = '0;
      end else if (joined_i[k] > ProjMax) begin
        c_i_o[k] = ProjMax[ProjW-1:0];
      end else if (joined_i[k] < ProjMin) begin
        c_i_o[k] = ProjMin[ProjW-1:0];
      end else begin
        c_i_o[k] = joined_i[k][ProjW-1:0];
      end
      if (k > int'(meta_q[Stages].order)) begin
        c_q_o[k] = '0;
      end else if (joined_q[k] > ProjMax) begin
        c_q_o[k] = ProjMax[ProjW-1:0];
      end else if (joined_q[k] < ProjMin) begin
        c_q_o[k] = ProjMin[ProjW-1:0];
      end else begin
        c_q_o[k] = joined_q[k][ProjW-1:0];
      end
    end
  end

  assign done_o = valid_q[Stages] && meta_q[Stages].last;
  assign done_slot_o = meta_q[Stages].slot;

  `CFI_ASSERT(ProjOrderLegal, valid_i |-> order_i <= OrderW'(OrderMax))

endmodule
