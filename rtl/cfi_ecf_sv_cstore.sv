`include "cfi_assert.svh"

module cfi_ecf_sv_cstore
  import cfi_ecf_pkg::*;
  import cfi_ecf_sv_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           col_write_i,
    input  logic           [FrameIdxW-1:0] col_index_i,
    input  cfi_ecf_corr_t  [FramesMax-1:0] col_data_i,
    input  logic                           check_i,
    input  logic                           read_i,
    input  logic           [ LaneIdxW-1:0] read_col_i,
    input  logic signed    [     ExpW-1:0] exp_i,
    input  logic           [  FramesW-1:0] frames_i,
    output cfi_ecf_sv_cn_t [    Lanes-1:0] cn_o
);

  localparam int unsigned ShiftedW = CnW + 1;
  localparam int unsigned WideW = CorrW + BlockExpMin + 1;
  localparam logic signed [ExpW-1:0] ExpLow = -ExpW'(BlockExpMin - 1);
  localparam logic signed [ExpW-1:0] ExpHigh = ExpW'(TraceW - BlockExpMin);

  // shift by e - 1, then round the last bit half up
  function automatic logic signed [CnW-1:0] normalize(logic signed [CorrW-1:0] x, logic right,
                                                      logic [ShiftAmtW-1:0] amount);
    logic signed [ShiftedW-1:0] shifted;
    shifted = ShiftedW'(right ? (WideW'(x) >>> amount) : (WideW'(x) <<< amount));
    return CnW'((shifted + ShiftedW'(1)) >>> 1);
  endfunction

  // exact upper triangle, the diagonal is real
  logic signed [CorrW-1:0] re_q[FramesMax][FramesMax];
  logic signed [CorrW-1:0] im_q[FramesMax][FramesMax];

  for (genvar m = 0; m < FramesMax; m++) begin : gen_col
    for (genvar n = 0; n <= m; n++) begin : gen_entry
      always_ff @(posedge clk_i) begin
        if (col_write_i && (col_index_i == FrameIdxW'(m))) begin
          re_q[n][m] <= col_data_i[n].re;
        end
      end
      if (n < m) begin : gen_im
        always_ff @(posedge clk_i) begin
          if (col_write_i && (col_index_i == FrameIdxW'(m))) begin
            im_q[n][m] <= col_data_i[n].im;
          end
        end
      end else begin : gen_real
        assign im_q[n][m] = '0;
      end
    end
  end

  logic right_q;
  logic [ShiftAmtW-1:0] amount_q;

  always_ff @(posedge clk_i) begin
    right_q  <= exp_i > 0;
    amount_q <= (exp_i > 0) ? ShiftAmtW'(exp_i - 1) : ShiftAmtW'(1 - exp_i);
  end

  for (genvar t = 0; t < Lanes; t++) begin : gen_lane
    logic signed [CorrW-1:0] pick_re[FramesMax];
    logic signed [CorrW-1:0] pick_im[FramesMax];
    logic signed [CorrW-1:0] sel_re_q;
    logic signed [CorrW-1:0] sel_im_q;
    cfi_ecf_sv_cn_t cn_q;

    // lane t sees row t of the upper triangle and column t above it
    for (genvar c = 0; c < FramesMax; c++) begin : gen_pick
      if (c >= t) begin : gen_row
        assign pick_re[c] = re_q[t][c];
        assign pick_im[c] = im_q[t][c];
      end else begin : gen_column
        assign pick_re[c] = re_q[c][t];
        assign pick_im[c] = im_q[c][t];
      end
    end

    // Select, and zero outside a read. Zero normalizes to zero, so the lane can or its operands together.
    always_ff @(posedge clk_i) begin
      if (read_i && (FramesW'(t) < frames_i)) begin
        sel_re_q <= pick_re[read_col_i];
        sel_im_q <= pick_im[read_col_i];
      end else begin
        sel_re_q <= '0;
        sel_im_q <= '0;
      end
    end

    // normalize
    always_ff @(posedge clk_i) begin
      cn_q.re <= normalize(sel_re_q, right_q, amount_q);
      cn_q.im <= normalize(sel_im_q, right_q, amount_q);
    end

    assign cn_o[t] = cn_q;
  end

`ifndef SYNTHESIS
  // a handed-over matrix is hermitian positive semidefinite on its diagonal and 2 x 2 minors
  localparam int unsigned CheckW = 2 * CorrW + 2;

  always_ff @(posedge clk_i) begin
    if (rst_ni && check_i) begin
      for (int m = 0; m < int'(frames_i); m++) begin
        CstoreDiagonal :
        assert (re_q[m][m] >= 0)
        else $error("C[%0d][%0d] is negative", m, m);
        for (int n = 0; n < m; n++) begin
          logic signed [CheckW-1:0] square;
          logic signed [CheckW-1:0] bound;
          square = CheckW'(re_q[n][m]) * CheckW'(re_q[n][m]) + CheckW'(im_q[n][m]) * CheckW'(im_q[n][m]);
          bound = CheckW'(re_q[n][n]) * CheckW'(re_q[m][m]);
          CstoreMinor :
          assert (square <= bound)
          else $error("|C[%0d][%0d]|^2 exceeds C[%0d][%0d] C[%0d][%0d]", n, m, n, n, m, m);
        end
      end
    end
  end
`endif

  `CFI_ASSERT(CstoreExponentRange, read_i |-> (exp_i >= ExpLow) && (exp_i <= ExpHigh))

endmodule
