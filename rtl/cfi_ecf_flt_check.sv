`include "cfi_assert.svh"

// simulation check that every filtered pixel is orthogonal to the basis it was filtered with
module cfi_ecf_flt_check
  import cfi_ecf_pkg::*;
#(
    parameter  int unsigned Vectors  = 6,
    parameter  int unsigned ProjW    = 36,
    parameter  int unsigned ProjFrac = 16,
    localparam int unsigned RowW     = Vectors * BasisWordW
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     load_i,
    input logic          [Vectors-1:0][2*ProjW-1:0] c_i,
    input logic                                     row_valid_i,
    input logic          [   RowW-1:0]              row_i,
    input logic                                     valid_i,
    input logic          [  RankW-1:0]              rank_i,
    input logic                                     first_i,
    input logic                                     last_i,
    input cfi_ecf_filt_t                            y_i
);

`ifndef SYNTHESIS
  typedef logic [Vectors-1:0][2*ProjW-1:0] coef_t;

  localparam real VectorScale = 2.0 ** BasisFrac;
  localparam real CoefScale = 2.0 ** ProjFrac;
  localparam real FiltScale = 2.0 ** FiltFrac;
  localparam real CoefRounding = 1.4142135623730951 / (2.0 * CoefScale);
  localparam real FiltRounding = 1.4142135623730951 / (2.0 * FiltScale);
  localparam real DoubleSlack = 1.0e-9;

  function automatic real vector_part(logic [RowW-1:0] row, int j, int part);
    logic signed [BasisW-1:0] word;
    word = row[BasisWordW*j+BasisW*part+:BasisW];
    return real'(word) / VectorScale;
  endfunction

  function automatic real coef_part(coef_t c, int j, int part);
    logic signed [ProjW-1:0] word;
    word = c[j][ProjW*part+:ProjW];
    return real'(word) / CoefScale;
  endfunction

  function automatic bit coef_at_limit(coef_t c);
    for (int j = 0; j < Vectors; j++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ProjW-1:0] word;
        word = c[j][ProjW*part+:ProjW];
        if (word == {1'b0, {(ProjW - 1) {1'b1}}} || word == {1'b1, {(ProjW - 1) {1'b0}}}) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit filt_at_limit(logic signed [FiltW-1:0] word);
    return word == {1'b0, {(FiltW - 1) {1'b1}}} || word == {1'b1, {(FiltW - 1) {1'b0}}};
  endfunction

  // rows and coefficients wait here for their output samples
  logic [RowW-1:0] rows_q[$];
  coef_t coefs_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q.delete();
      coefs_q.delete();
    end else begin
      if (load_i) begin
        coefs_q.push_back(c_i);
      end
      if (row_valid_i) begin
        rows_q.push_back(row_i);
      end
      if (valid_i) begin
        void'(rows_q.pop_front());
      end
      if (valid_i && last_i) begin
        void'(coefs_q.pop_front());
      end
    end
  end

  // running sums of the pixel
  real dot_re_q[Vectors];
  real dot_im_q[Vectors];
  real abs_sum_q[Vectors];
  real gram_re_q[Vectors][Vectors];
  real gram_im_q[Vectors][Vectors];
  logic saturated_q;

  real dot_re[Vectors];
  real dot_im[Vectors];
  real abs_sum[Vectors];
  real gram_re[Vectors][Vectors];
  real gram_im[Vectors][Vectors];
  logic saturated;
  real measured[Vectors];
  real bound[Vectors];
  real ratio;
  real rounding_ratio;
  logic checked;

  always_comb begin
    logic [RowW-1:0] row;
    coef_t c;
    real y_re;
    real y_im;
    real rounding_share;
    real rounding_part;
    int rank;
    row = (rows_q.size() != 0) ? rows_q[0] : '0;
    c = (coefs_q.size() != 0) ? coefs_q[0] : '0;
    rank = int'(rank_i);
    y_re = real'(y_i.i) / FiltScale;
    y_im = real'(y_i.q) / FiltScale;
    saturated = filt_at_limit(y_i.i) || filt_at_limit(y_i.q) || (!first_i && saturated_q);
    for (int j = 0; j < Vectors; j++) begin
      real v_re;
      real v_im;
      v_re = vector_part(row, j, 0);
      v_im = vector_part(row, j, 1);
      dot_re[j] = first_i ? 0.0 : dot_re_q[j];
      dot_im[j] = first_i ? 0.0 : dot_im_q[j];
      abs_sum[j] = first_i ? 0.0 : abs_sum_q[j];
      if (j < rank) begin
        dot_re[j] += v_re * y_re + v_im * y_im;
        dot_im[j] += v_re * y_im - v_im * y_re;
        abs_sum[j] += $sqrt(v_re * v_re + v_im * v_im);
      end
      for (int l = 0; l < Vectors; l++) begin
        real w_re;
        real w_im;
        w_re = vector_part(row, l, 0);
        w_im = vector_part(row, l, 1);
        gram_re[j][l] = first_i ? 0.0 : gram_re_q[j][l];
        gram_im[j][l] = first_i ? 0.0 : gram_im_q[j][l];
        if (j < rank && l < rank) begin
          gram_re[j][l] += v_re * w_re + v_im * w_im;
          gram_im[j][l] += v_re * w_im - v_im * w_re;
        end
      end
    end

    // |sum of conj(v_j) y| against its bound, for j below the rank
    checked = valid_i && last_i && !saturated && !coef_at_limit(c);
    ratio = 0.0;
    rounding_ratio = 0.0;
    for (int j = 0; j < Vectors; j++) begin
      measured[j] = $sqrt(dot_re[j] * dot_re[j] + dot_im[j] * dot_im[j]);
      bound[j] = CoefRounding + FiltRounding * abs_sum[j] + DoubleSlack;
      for (int l = 0; l < Vectors; l++) begin
        real g_re;
        real c_re;
        real c_im;
        g_re = gram_re[j][l] - ((j == l) ? 1.0 : 0.0);
        c_re = coef_part(c, l, 0);
        c_im = coef_part(c, l, 1);
        if (l < rank) begin
          bound[j] += $sqrt(g_re * g_re + gram_im[j][l] * gram_im[j][l]) *
              $sqrt(c_re * c_re + c_im * c_im);
        end
      end
      if (j < rank && measured[j] / bound[j] > ratio) begin
        ratio = measured[j] / bound[j];
      end

      // the part of the measure left to the two roundings, against their share of the bound
      rounding_share = CoefRounding + FiltRounding * abs_sum[j];
      rounding_part  = (measured[j] - (bound[j] - rounding_share - DoubleSlack)) / rounding_share;
      if (j < rank && rounding_part > rounding_ratio) begin
        rounding_ratio = rounding_part;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      dot_re_q <= dot_re;
      dot_im_q <= dot_im;
      abs_sum_q <= abs_sum;
      gram_re_q <= gram_re;
      gram_im_q <= gram_im;
      saturated_q <= saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && checked) begin
      for (int j = 0; j < Vectors; j++) begin
        if (j < int'(rank_i)) begin
          if (measured[j] > bound[j]) begin
            $fatal(1, "pixel output not orthogonal to vector %0d: %g above the bound %g LSB in %m",
                   j, measured[j], bound[j]);
          end
        end
      end
    end
  end

  `CFI_ASSERT(CheckRowQueued, valid_i |-> rows_q.size() != 0)
  `CFI_ASSERT(CheckCoefQueued, valid_i |-> coefs_q.size() != 0)
`else
  logic unused_ports;
  assign unused_ports = ^{clk_i, rst_ni, load_i, c_i, row_valid_i, row_i, valid_i, rank_i, first_i, last_i, y_i};
`endif

endmodule
