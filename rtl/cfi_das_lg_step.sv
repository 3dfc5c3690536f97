`include "cfi_assert.svh"

module cfi_das_lg_step
  import cfi_das_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfi_das_line_t                 line_i,
    input logic          [DepthIdxW-1:0] depth_i,

    output logic signed [CoordW-1:0] x_o,
    output logic signed [CoordW-1:0] z_o,
    output logic signed [CoordW-1:0] t_o,
    output logic signed [CoordW-1:0] a_o,
    output logic signed [CoordW-1:0] r_o,
    output logic        [PhaseW-1:0] psi_o
);

  localparam int unsigned Coords = 5;
  localparam int unsigned SplitW = StepW / 2;
  localparam int unsigned PartHighW = StepW - SplitW + DepthIdxW + 1;
  localparam int unsigned PartLowW = SplitW + DepthIdxW;
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (StepShift - 1);

  // stage 1: registered entry, and the depth once for each product to spare its fan-out
  logic signed [CoordW-1:0] base_q[Coords];
  logic signed [StepW-1:0] step_q[Coords];
  logic [PsiW-1:0] psi_base_q;
  logic [PsiW-1:0] psi_step_q;
  logic [DepthIdxW-1:0] depth_q[Coords+1];

  // stage 2: k times the high and low halves of each step
  logic signed [CoordW-1:0] base2_q[Coords];
  logic signed [PartHighW-1:0] part_high_q[Coords];
  logic [PartLowW-1:0] part_low_q[Coords];
  logic [PsiW-1:0] psi_base2_q;
  logic [PsiW-SplitW-1:0] psi_high_q;
  logic [PsiW-1:0] psi_low_q;

  // stage 3: rounded values
  logic signed [CoordW-1:0] value_q[Coords];
  logic [PhaseW-1:0] psi_q;

  logic signed [AccW-1:0] acc[Coords];

  always_ff @(posedge clk_i) begin
    base_q[0] <= line_i.x0;
    base_q[1] <= line_i.z0;
    base_q[2] <= line_i.t0;
    base_q[3] <= line_i.a0;
    base_q[4] <= line_i.r0;
    step_q[0] <= line_i.x_step;
    step_q[1] <= line_i.z_step;
    step_q[2] <= line_i.t_step;
    step_q[3] <= line_i.a_step;
    step_q[4] <= line_i.r_step;
    psi_base_q <= line_i.psi0;
    psi_step_q <= line_i.psi_step;
    for (int c = 0; c <= Coords; c++) begin
      depth_q[c] <= depth_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Coords; c++) begin
      base2_q[c] <= base_q[c];
      part_high_q[c] <= $signed(step_q[c][StepW-1:SplitW]) * $signed({1'b0, depth_q[c]});
      part_low_q[c] <= step_q[c][SplitW-1:0] * depth_q[c];
    end
    psi_base2_q   <= psi_base_q;
    psi_high_q    <= (PsiW - SplitW)'(psi_step_q[PsiW-1:SplitW] * depth_q[Coords]);
    psi_low_q     <= PsiW'(psi_step_q[SplitW-1:0] * depth_q[Coords]);
  end

  // b * 2^12 + k * d, rounded half up to s11.16 and wrapped to 28 bits
  always_comb begin
    for (int c = 0; c < Coords; c++) begin
      acc[c] = (AccW'(base2_q[c]) <<< StepShift) + (AccW'(part_high_q[c]) <<< SplitW)
             + $signed(AccW'(part_low_q[c])) + Half;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Coords; c++) begin
      value_q[c] <= CoordW'(acc[c] >>> StepShift);
    end
    psi_q <= PhaseW'((psi_base2_q + {psi_high_q, SplitW'(0)} + psi_low_q) >> (PsiW - PhaseW));
  end

  assign x_o   = value_q[0];
  assign z_o   = value_q[1];
  assign t_o   = value_q[2];
  assign a_o   = value_q[3];
  assign r_o   = value_q[4];
  assign psi_o = psi_q;

  `CFI_ASSERT(StepLatency, LgStepLatency == 3)

endmodule
