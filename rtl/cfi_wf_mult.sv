`include "cfi_assert.svh"

// two-stage signed multiplier, product split as high * 2^SplitAt + low
module cfi_wf_mult #(
    parameter int unsigned WidthA = 16,
    parameter int unsigned WidthB = 32,
    parameter int unsigned ChunkW = 8,
    parameter int unsigned SplitAt = 24,
    localparam int unsigned ProductW = WidthA + WidthB,
    localparam int unsigned Chunks = (WidthB + ChunkW - 1) / ChunkW,
    localparam int unsigned GrowW = $clog2(Chunks),
    localparam int unsigned LowW = SplitAt + GrowW,
    localparam int unsigned HighW = ProductW - SplitAt + GrowW
) (
    input  logic                     clk_i,
    input  logic signed [WidthA-1:0] a_i,
    input  logic signed [WidthB-1:0] b_i,
    output logic        [  LowW-1:0] low_o,
    output logic signed [ HighW-1:0] high_o
);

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

  // The parts are summed below and above the split separately, so no carry runs across the split and each
  // sum stays short. The caller adds the low sum's carries into the high sum later.
  function automatic logic signed [ProductW-1:0] placed(logic signed [PartW-1:0] part,
                                                        int unsigned chunk);
    return ProductW'(part) <<< (chunk * ChunkW);
  endfunction

  always_ff @(posedge clk_i) begin
    logic [LowW-1:0] low_sum;
    logic signed [HighW-1:0] high_sum;
    low_sum  = '0;
    high_sum = '0;
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      low_sum += LowW'(placed(part_q[chunk], chunk) & ((ProductW'(1) << SplitAt) - 1));
      high_sum += HighW'(placed(part_q[chunk], chunk) >>> SplitAt);
    end
    low_o  <= low_sum;
    high_o <= high_sum;
  end

endmodule
