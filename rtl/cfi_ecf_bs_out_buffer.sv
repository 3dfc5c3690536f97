`include "cfi_assert.svh"

// small in-order buffer that takes up to two entries an edge and gives one
module cfi_ecf_bs_out_buffer #(
    parameter  int unsigned Width  = 36,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [       1:0] push_count_i,
    input  logic [ Width-1:0] push_first_i,
    input  logic [ Width-1:0] push_second_i,
    input  logic              pop_i,
    output logic [ Width-1:0] pop_data_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  // the pointers wrap by overflow
  if (Depth != (1 << PtrW)) begin : gen_depth_check
    $error("out buffer depth must be a power of two");
  end

  logic [ Width-1:0] entry_q  [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [  PtrW-1:0] wr_next;

  assign wr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count_i);
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_count_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_count_i != 2'd0) begin
      entry_q[wr_ptr_q] <= push_first_i;
    end
    if (push_count_i == 2'd2) begin
      entry_q[wr_next] <= push_second_i;
    end
  end

  assign pop_data_o = entry_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `CFI_ASSERT(OutBufferPushCount, push_count_i != 2'd3)
  `CFI_ASSERT(OutBufferNoOverflow, 32'(count_q) + 32'(push_count_i) - 32'(pop_i) <= Depth)
  `CFI_ASSERT(OutBufferNoUnderflow, pop_i |-> !empty_o)
  `CFI_ASSERT(OutBufferCount, 32'(count_q) <= Depth)

endmodule
