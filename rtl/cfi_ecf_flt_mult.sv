`include "cfi_assert.svh"

// Pipelined signed multiplier whose product is kept as high * 2^SplitAt + low, low unsigned. Both
// operands are cut into pieces, the top piece signed, so that every partial product stays short. It takes
// two stages when a is one piece and three otherwise.
module cfi_ecf_flt_mult #(
    parameter  int unsigned WidthA   = 24,
    parameter  int unsigned WidthB   = 36,
    parameter  int unsigned PieceA   = 12,
    parameter  int unsigned PieceB   = 9,
    parameter  int unsigned SplitAt  = 26,
    localparam int unsigned PiecesA  = (WidthA + PieceA - 1) / PieceA,
    localparam int unsigned PiecesB  = (WidthB + PieceB - 1) / PieceB,
    localparam int unsigned ProductW = WidthA + WidthB,
    localparam int unsigned LowW     = SplitAt + $clog2(PiecesA * PiecesB),
    localparam int unsigned HighW    = ProductW - SplitAt + 1
) (
    input  logic                     clk_i,
    input  logic signed [WidthA-1:0] a_i,
    input  logic signed [WidthB-1:0] b_i,
    output logic        [  LowW-1:0] low_o,
    output logic signed [ HighW-1:0] high_o
);

  localparam int unsigned PartW = PieceA + PieceB + 2;
  localparam int unsigned PlacedW = ProductW + 1;
  localparam int unsigned RowLowW = SplitAt + $clog2(PiecesB);

  function automatic logic signed [PieceA:0] piece_a(logic signed [WidthA-1:0] value,
                                                     int unsigned piece);
    if (piece == PiecesA - 1) begin
      return (PieceA + 1)'($signed(value >>> (piece * PieceA)));
    end
    return $signed({1'b0, PieceA'(value >> (piece * PieceA))});
  endfunction

  function automatic logic signed [PieceB:0] piece_b(logic signed [WidthB-1:0] value,
                                                     int unsigned piece);
    if (piece == PiecesB - 1) begin
      return (PieceB + 1)'($signed(value >>> (piece * PieceB)));
    end
    return $signed({1'b0, PieceB'(value >> (piece * PieceB))});
  endfunction

  // partial products
  logic signed [PartW-1:0] part_q[PiecesA][PiecesB];

  always_ff @(posedge clk_i) begin
    for (int unsigned pa = 0; pa < PiecesA; pa++) begin
      for (int unsigned pb = 0; pb < PiecesB; pb++) begin
        part_q[pa][pb] <= PartW'(piece_a(a_i, pa)) * PartW'(piece_b(b_i, pb));
      end
    end
  end

  // The parts are summed below and above the split separately, so no carry crosses the split and each
  // sum stays short. The caller adds the carries of the low sum into the high sum later.
  logic [RowLowW-1:0] row_low_q[PiecesA];
  logic signed [HighW-1:0] row_high_q[PiecesA];

  always_ff @(posedge clk_i) begin
    for (int unsigned pa = 0; pa < PiecesA; pa++) begin
      logic [RowLowW-1:0] low_sum;
      logic signed [HighW-1:0] high_sum;
      low_sum  = '0;
      high_sum = '0;
      for (int unsigned pb = 0; pb < PiecesB; pb++) begin
        logic signed [PlacedW-1:0] placed;
        placed = PlacedW'(part_q[pa][pb]) <<< (pa * PieceA + pb * PieceB);
        low_sum += RowLowW'(placed[SplitAt-1:0]);
        high_sum += HighW'(placed >>> SplitAt);
      end
      row_low_q[pa]  <= low_sum;
      row_high_q[pa] <= high_sum;
    end
  end

  if (PiecesA > 1) begin : gen_rows
    logic [LowW-1:0] low_q;
    logic signed [HighW-1:0] high_q;

    always_ff @(posedge clk_i) begin
      logic [LowW-1:0] low_sum;
      logic signed [HighW-1:0] high_sum;
      low_sum  = '0;
      high_sum = '0;
      for (int unsigned pa = 0; pa < PiecesA; pa++) begin
        low_sum += LowW'(row_low_q[pa]);
        high_sum += row_high_q[pa];
      end
      low_q  <= low_sum;
      high_q <= high_sum;
    end

    assign low_o  = low_q;
    assign high_o = high_q;
  end else begin : gen_row
    assign low_o  = LowW'(row_low_q[0]);
    assign high_o = row_high_q[0];
  end

endmodule
