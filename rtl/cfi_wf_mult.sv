`include "cfi_assert.svh"

// signed product in two stages, split on the second factor
module cfi_wf_mult #(
    parameter  int unsigned WidthA   = 16,
    parameter  int unsigned WidthB   = 24,
    parameter  int unsigned SplitW   = 12,
    localparam int unsigned ProductW = WidthA + WidthB
) (
    input  logic                       clk_i,
    input  logic signed [  WidthA-1:0] a_i,
    input  logic signed [  WidthB-1:0] b_i,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned LowW = WidthA + SplitW + 1;
  localparam int unsigned HighW = WidthA + WidthB - SplitW;

  logic signed [ LowW-1:0] low_q;
  logic signed [HighW-1:0] high_q;

  // partial products
  always_ff @(posedge clk_i) begin
    low_q  <= LowW'(a_i) * $signed({1'b0, b_i[SplitW-1:0]});
    high_q <= HighW'(a_i) * $signed(b_i[WidthB-1:SplitW]);
  end

  // recombine
  always_ff @(posedge clk_i) begin
    product_o <= (ProductW'(high_q) <<< SplitW) + ProductW'(low_q);
  end

endmodule
