`include "cfi_assert.svh"

// small flop fifo with first-word fall-through
module cfi_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ Width-1:0] push_data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] pop_data_o,
    output logic              empty_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  logic [ Width-1:0] entry_q  [Depth];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = entry_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == CountW'(Depth));
  assign count_o = count_q;

  `CFI_ASSERT(FifoNoOverflow, push_i |-> !full_o || pop_i)
  `CFI_ASSERT(FifoNoUnderflow, pop_i |-> !empty_o)
  `CFI_ASSERT(FifoPointersInRange, (32'(rd_ptr_q) < Depth) && (32'(wr_ptr_q) < Depth))

endmodule
