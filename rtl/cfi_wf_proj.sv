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

  localparam int unsigned ProductW = SampleW + CoefW;
  localparam int unsigned AccW = ProductW + EnsIdxW + 1;
  localparam int unsigned RoundShift = CoefFrac - ProjFrac;
  localparam logic signed [AccW-1:0] RoundHalf = AccW'(1) <<< (RoundShift - 1);
  localparam int unsigned MultStages = 2;
  localparam int unsigned ShiftedW = AccW - RoundShift;
  localparam logic signed [ShiftedW-1:0] ProjMax = (ShiftedW'(1) <<< (ProjW - 1)) - 1;
  localparam logic signed [ShiftedW-1:0] ProjMin = -(ShiftedW'(1) <<< (ProjW - 1));

  typedef struct packed {
    logic first;
    logic last;
    logic [BufferSlotW-1:0] slot;
    logic [OrderW-1:0] order;
  } meta_t;

  logic [MultStages:0] valid_q;
  meta_t meta_q[MultStages+1];

  logic signed [ProductW-1:0] product_i[BasisMax];
  logic signed [ProductW-1:0] product_q[BasisMax];
  logic signed [AccW-1:0] acc_i_q[BasisMax];
  logic signed [AccW-1:0] acc_q_q[BasisMax];

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MultStages-1:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= '{first: first_i, last: last_i, slot: slot_i, order: order_i};
    for (int stage = 1; stage <= MultStages; stage++) begin
      meta_q[stage] <= meta_q[stage-1];
    end
  end

  // ten products
  for (genvar k = 0; k < BasisMax; k++) begin : gen_basis
    cfi_wf_mult #(
        .WidthA(SampleW),
        .WidthB(CoefW),
        .ChunkW(CoefW / 3)
    ) u_mult_i (
        .clk_i    (clk_i),
        .a_i      (x_i.i),
        .b_i      (coef_i[CoefW*k+:CoefW]),
        .product_o(product_i[k])
    );

    cfi_wf_mult #(
        .WidthA(SampleW),
        .WidthB(CoefW),
        .ChunkW(CoefW / 3)
    ) u_mult_q (
        .clk_i    (clk_i),
        .a_i      (x_i.q),
        .b_i      (coef_i[CoefW*k+:CoefW]),
        .product_o(product_q[k])
    );
  end

  // accumulate, seeded with the rounding half
  always_ff @(posedge clk_i) begin
    if (valid_q[MultStages-1]) begin
      for (int k = 0; k < BasisMax; k++) begin
        acc_i_q[k] <= (meta_q[MultStages-1].first ? RoundHalf : acc_i_q[k]) + AccW'(product_i[k]);
        acc_q_q[k] <= (meta_q[MultStages-1].first ? RoundHalf : acc_q_q[k]) + AccW'(product_q[k]);
      end
    end
  end

  function automatic logic [ProjW-1:0] round_saturate(logic signed [ShiftedW-1:0] shifted);
    if (shifted > ProjMax) begin
      return ProjMax[ProjW-1:0];
    end
    if (shifted < ProjMin) begin
      return ProjMin[ProjW-1:0];
    end
    return shifted[ProjW-1:0];
  endfunction

  // rounding and saturation, unused vectors forced to zero
  always_comb begin
    for (int k = 0; k < BasisMax; k++) begin
      if (k <= int'(meta_q[MultStages].order)) begin
        c_i_o[k] = round_saturate(acc_i_q[k][AccW-1:RoundShift]);
        c_q_o[k] = round_saturate(acc_q_q[k][AccW-1:RoundShift]);
      end else begin
        c_i_o[k] = '0;
        c_q_o[k] = '0;
      end
    end
  end

  assign done_o = valid_q[MultStages] && meta_q[MultStages].last;
  assign done_slot_o = meta_q[MultStages].slot;

  `CFI_ASSERT(ProjOrderLegal, valid_i |-> order_i <= OrderW'(OrderMax))

endmodule
