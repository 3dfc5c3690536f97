`include "cfi_assert.svh"

// two-stage signed multiplier
module cfi_wf_mult #(
    parameter  int unsigned WidthA   = 16,
    parameter  int unsigned WidthB   = 24,
    parameter  int unsigned ChunkW   = 8,
    localparam int unsigned ProductW = WidthA + WidthB
) (
    input  logic                       clk_i,
    input  logic signed [  WidthA-1:0] a_i,
    input  logic signed [  WidthB-1:0] b_i,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned Chunks = (WidthB + ChunkW - 1) / ChunkW;
  localparam int unsigned PartW = WidthA + ChunkW + 1;

  logic signed [PartW-1:0] part_q[Chunks];

  // the top chunk carries the sign, the others are unsigned
  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : gen_chunk
    localparam int unsigned Low = chunk * ChunkW;
    if (chunk == Chunks - 1) begin : gen_top
      always_ff @(posedge clk_i) begin
        part_q[chunk] <= PartW'(a_i) * PartW'($signed(b_i[WidthB-1:Low]));
      end
    end else begin : gen_low
      always_ff @(posedge clk_i) begin
        part_q[chunk] <= PartW'(a_i) * $signed({1'b0, b_i[Low+:ChunkW]});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [ProductW-1:0] sum;
    sum = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      sum += ProductW'(part_q[chunk]) <<< (chunk * ChunkW);
    end
    product_o <= sum;
  end

endmodule
