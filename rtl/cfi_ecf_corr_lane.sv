`include "cfi_assert.svh"

module cfi_ecf_corr_lane
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned Row = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          load_i,
    input  logic          [FrameIdxW-1:0] load_index_i,
    input  cfi_ecf_iq_t                   load_sample_i,
    input  cfi_ecf_iq_t                   sample_i,
    input  logic          [FrameIdxW-1:0] read_index_i,
    input  logic                          read_zero_i,
    input  logic                          sum_valid_i,
    input  logic          [FrameIdxW-1:0] sum_index_i,
    input  logic                          sum_copy_i,
    output cfi_ecf_corr_t                 col_o
);

  localparam int unsigned Columns = FramesMax - Row;
  localparam int unsigned OffsetW = (Columns > 1) ? $clog2(Columns) : 1;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned TermW = ProductW + 1;

  // earlier sample of the pixel and the row operand
  cfi_ecf_iq_t history_q;
  cfi_ecf_iq_t operand_q;
  logic own_index;

  assign own_index = (load_index_i == FrameIdxW'(Row));

  always_ff @(posedge clk_i) begin
    if (load_i && own_index) begin
      history_q <= load_sample_i;
    end
    if (load_i) begin
      operand_q <= own_index ? load_sample_i : history_q;
    end
  end

  // a * conj(b) as four registered products
  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;

  always_ff @(posedge clk_i) begin
    prod_ii_q <= operand_q.i * sample_i.i;
    prod_qq_q <= operand_q.q * sample_i.q;
    prod_iq_q <= operand_q.i * sample_i.q;
    prod_qi_q <= operand_q.q * sample_i.i;
  end

  // product terms and the column read
  logic signed [TermW-1:0] term_re_q;
  logic signed [TermW-1:0] term_im_q;
  cfi_ecf_corr_t acc_q[Columns];
  cfi_ecf_corr_t read_q;
  cfi_ecf_corr_t read_value;
  logic [OffsetW-1:0] read_offset;
  logic read_below;
  logic sum_below;

  assign read_offset = OffsetW'(read_index_i - FrameIdxW'(Row));

  if (Row > 0) begin : gen_below
    assign read_below = (read_index_i < FrameIdxW'(Row));
    assign sum_below  = (sum_index_i < FrameIdxW'(Row));
  end else begin : gen_first_row
    assign read_below = 1'b0;
    assign sum_below  = 1'b0;
  end

  // and-or select, so no index passes the end of the row
  always_comb begin
    read_value = '0;
    for (int column = 0; column < Columns; column++) begin
      if (!read_zero_i && !read_below && (read_offset == OffsetW'(column))) begin
        read_value = acc_q[column];
      end
    end
  end

  // A row below the column reads zero and takes a zero term, so its sum is zero with no select after the add.
  always_ff @(posedge clk_i) begin
    term_re_q <= read_below ? '0 : TermW'(prod_ii_q) + TermW'(prod_qq_q);
    term_im_q <= read_below ? '0 : TermW'(prod_qi_q) - TermW'(prod_iq_q);
    read_q <= read_value;
  end

  // accumulate, or hand the finished sum over
  logic active;
  logic [OffsetW-1:0] sum_offset;
  cfi_ecf_corr_t sum;

  assign active = sum_valid_i && !sum_below;
  assign sum_offset = OffsetW'(sum_index_i - FrameIdxW'(Row));
  assign sum.re = read_q.re + CorrW'(term_re_q);
  assign sum.im = read_q.im + CorrW'(term_im_q);

  // The write-back takes a cycle of its own to keep the add off the accumulator's write select. A column's
  // next update comes a whole pixel (N cycles) later, so no read meets a sum still on its way back.
  logic write_q;
  logic [OffsetW-1:0] write_offset_q;
  cfi_ecf_corr_t write_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= active && !sum_copy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_offset_q <= sum_offset;
    write_sum_q <= sum;
    if (write_q) begin
      acc_q[write_offset_q] <= write_sum_q;
    end
    if (sum_valid_i && sum_copy_i) begin
      col_o <= sum;
    end
  end

  `CFI_ASSERT(LaneOffsetInRange, active |-> (32'(sum_offset) < Columns))
  `CFI_ASSERT(LaneWriteInRange, write_q |-> (32'(write_offset_q) < Columns))
  `CFI_ASSERT(LaneBelowZero, (sum_valid_i && sum_below) |-> (sum == '0))
  `CFI_ASSERT(LaneDiagonalReal, (active && (sum_index_i == FrameIdxW'(Row))) |-> (term_im_q == '0))

endmodule
