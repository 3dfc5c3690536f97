`include "cfi_assert.svh"

// leading-zero count in two stages, per byte and then the first nonzero byte
module cfi_est_lzc #(
    parameter  int unsigned Width     = 73,
    localparam int unsigned Groups    = (Width + 7) / 8,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned CountW    = GroupIdxW + 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [ Width-1:0] value_i,
    output logic [CountW-1:0] count_o,
    output logic              zero_o
);

  localparam int unsigned PadW = Groups * 8;

  logic [PadW-1:0] padded;
  logic [Groups-1:0] byte_nonzero_q;
  logic [Groups-1:0][2:0] byte_count_q;

  function automatic logic [2:0] byte_zeros(logic [7:0] value);
    logic [2:0] count;
    count = 3'd7;
    for (int k = 0; k < 8; k++) begin
      if (value[k]) begin
        count = 3'(7 - k);
      end
    end
    return count;
  endfunction

  // low-side padding keeps the count of the top bits
  assign padded = {value_i, (PadW - Width)'(0)};

  // stage a, per byte
  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < Groups; g++) begin
      byte_nonzero_q[g] <= |padded[PadW-1-8*g-:8];
      byte_count_q[g]   <= byte_zeros(padded[PadW-1-8*g-:8]);
    end
  end

  // stage b, first nonzero byte from the top
  always_ff @(posedge clk_i) begin
    count_o <= '1;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (byte_nonzero_q[g]) begin
        count_o <= {GroupIdxW'(g), byte_count_q[g]};
      end
    end
    zero_o <= ~|byte_nonzero_q;
  end

  `CFI_ASSERT(LzcCountRange, valid_i && !zero_o |-> count_o < CountW'(Width))
  `CFI_ASSERT_KNOWN(LzcKnown, valid_i ? {count_o, zero_o} : '0)

endmodule
