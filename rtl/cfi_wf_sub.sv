`include "cfi_assert.svh"

// subtraction pass datapath, one component
module cfi_wf_sub
  import cfi_pkg::*;
(
    input  logic                                  clk_i,
    input  logic        [BasisMax-1:0][ProjW-1:0] c_i,
    input  logic        [CoefRowW-1:0]            coef_i,
    input  logic        [BasisMax-1:0]            use_i,
    input  logic signed [ SampleW-1:0]            x_i,
    output logic signed [   FiltW-1:0]            y_o
);

  localparam int unsigned ProductW = ProjW + CoefW;
  localparam int unsigned TotalW = ProductW + 3;
  localparam int unsigned SampleShift = ProjFrac + CoefFrac;
  localparam int unsigned RoundShift = SampleShift - FiltFrac;
  localparam logic signed [TotalW-1:0] RoundHalf = TotalW'(1) <<< (RoundShift - 1);
  localparam int unsigned MultStages = 2;
  localparam int unsigned ShiftedW = TotalW - RoundShift;
  localparam logic signed [ShiftedW-1:0] FiltMax = (ShiftedW'(1) <<< (FiltW - 1)) - 1;
  localparam logic signed [ShiftedW-1:0] FiltMin = -(ShiftedW'(1) <<< (FiltW - 1));

  logic signed [ProductW-1:0] product[BasisMax];
  logic [BasisMax-1:0] use_q[MultStages];
  logic signed [SampleW-1:0] x_q[MultStages];

  logic signed [TotalW-1:0] pair_low_q;
  logic signed [TotalW-1:0] pair_high_q;
  logic signed [TotalW-1:0] rest_q;
  logic signed [TotalW-1:0] basis_sum_q;
  logic signed [TotalW-1:0] rest_d_q;
  logic signed [ShiftedW-1:0] total_q;

  // the bits below the rounding point only feed the carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TotalW-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < BasisMax; k++) begin : gen_basis
    cfi_wf_mult #(
        .WidthA(ProjW),
        .WidthB(CoefW),
        .ChunkW(CoefW / 3)
    ) u_mult (
        .clk_i    (clk_i),
        .a_i      (c_i[k]),
        .b_i      (coef_i[CoefW*k+:CoefW]),
        .product_o(product[k])
    );
  end

  always_ff @(posedge clk_i) begin
    use_q[0] <= use_i;
    x_q[0]   <= x_i;
    for (int stage = 1; stage < MultStages; stage++) begin
      use_q[stage] <= use_q[stage-1];
      x_q[stage]   <= x_q[stage-1];
    end
  end

  function automatic logic signed [TotalW-1:0] term(logic signed [ProductW-1:0] value,
                                                    logic enable);
    return enable ? TotalW'(value) : '0;
  endfunction

  // adder tree, one level a stage
  always_ff @(posedge clk_i) begin
    pair_low_q <= term(
        product[0], use_q[MultStages-1][0]
    ) + term(
        product[1], use_q[MultStages-1][1]
    );
    pair_high_q <= term(
        product[2], use_q[MultStages-1][2]
    ) + term(
        product[3], use_q[MultStages-1][3]
    );
    rest_q <= ((TotalW'(x_q[MultStages-1]) <<< SampleShift) + RoundHalf) - term(
        product[4], use_q[MultStages-1][4]
    );

    basis_sum_q <= pair_low_q + pair_high_q;
    rest_d_q <= rest_q;

    total_q <= total[TotalW-1:RoundShift];
  end

  assign total = rest_d_q - basis_sum_q;

  // floor shift and saturation
  always_comb begin
    if (total_q > FiltMax) begin
      y_o = FiltMax[FiltW-1:0];
    end else if (total_q < FiltMin) begin
      y_o = FiltMin[FiltW-1:0];
    end else begin
      y_o = total_q[FiltW-1:0];
    end
  end

endmodule
