`include "cfi_assert.svh"

// two-stage signed multiplier, b taken as a signed high piece and an unsigned low piece
module cfi_ecf_flt_mult #(
    parameter  int unsigned WidthA   = 24,
    parameter  int unsigned WidthB   = 16,
    parameter  int unsigned LowW     = 8,
    localparam int unsigned ProductW = WidthA + WidthB
) (
    input  logic                       clk_i,
    input  logic signed [  WidthA-1:0] a_i,
    input  logic signed [  WidthB-1:0] b_i,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned HighW = WidthB - LowW;
  localparam int unsigned LowPartW = WidthA + LowW + 1;
  localparam int unsigned HighPartW = WidthA + HighW;

  logic signed [LowW:0] low_piece;
  logic signed [HighW-1:0] high_piece;
  logic signed [LowPartW-1:0] low_part_q;
  logic signed [HighPartW-1:0] high_part_q;
  logic signed [ProductW-1:0] product_q;

  assign low_piece  = $signed({1'b0, b_i[LowW-1:0]});
  assign high_piece = $signed(b_i[WidthB-1:LowW]);

  // partial products
  always_ff @(posedge clk_i) begin
    low_part_q  <= a_i * low_piece;
    high_part_q <= a_i * high_piece;
  end

  // join
  always_ff @(posedge clk_i) begin
    product_q <= (ProductW'(high_part_q) <<< LowW) + ProductW'(low_part_q);
  end

  assign product_o = product_q;

endmodule
