`include "cfi_assert.svh"

// Signed multiplier kept as registered partial products. Both operands are cut into pieces, the top piece
// signed and the others unsigned, so that every partial product stays short. Part (pa, pb) carries the
// weight 2^(pa*PieceA + pb*PieceB), and the caller adds the parts in carry-save form.
module cfi_ecf_flt_mult #(
    parameter  int unsigned WidthA  = 24,
    parameter  int unsigned WidthB  = 36,
    parameter  int unsigned PieceA  = 12,
    parameter  int unsigned PieceB  = 9,
    localparam int unsigned PiecesA = (WidthA + PieceA - 1) / PieceA,
    localparam int unsigned PiecesB = (WidthB + PieceB - 1) / PieceB,
    localparam int unsigned PartW   = PieceA + PieceB + 2
) (
    input  logic                                              clk_i,
    input  logic signed [ WidthA-1:0]                         a_i,
    input  logic signed [ WidthB-1:0]                         b_i,
    output logic        [PiecesA-1:0][PiecesB-1:0][PartW-1:0] part_o
);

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

  always_ff @(posedge clk_i) begin
    for (int unsigned pa = 0; pa < PiecesA; pa++) begin
      for (int unsigned pb = 0; pb < PiecesB; pb++) begin
        part_o[pa][pb] <= PartW'(piece_a(a_i, pa)) * PartW'(piece_b(b_i, pb));
      end
    end
  end

endmodule
