`include "cfi_assert.svh"

module cfi_ecf_sv_tree
  import cfi_ecf_pkg::*;
  import cfi_ecf_sv_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  cfi_ecf_sv_prod_t [Lanes-1:0] prod_i,
    output logic                         valid_o,
    output logic signed      [ SumW-1:0] sum_re_o,
    output logic signed      [ SumW-1:0] sum_im_o
);

  localparam int unsigned Levels = LaneIdxW;

  logic [Levels-1:0] valid_q;
  logic signed [SumW-1:0] re_q[Levels][Lanes/2];
  logic signed [SumW-1:0] im_q[Levels][Lanes/2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Levels-2:0], valid_i};
    end
  end

  // one adder level per stage
  for (genvar l = 0; l < Levels; l++) begin : gen_level
    localparam int unsigned Count = Lanes >> (l + 1);
    for (genvar k = 0; k < Count; k++) begin : gen_node
      logic signed [SumW-1:0] left_re;
      logic signed [SumW-1:0] left_im;
      logic signed [SumW-1:0] right_re;
      logic signed [SumW-1:0] right_im;
      logic enable;

      if (l == 0) begin : gen_leaf
        assign left_re  = SumW'(prod_i[2*k].re);
        assign left_im  = SumW'(prod_i[2*k].im);
        assign right_re = SumW'(prod_i[2*k+1].re);
        assign right_im = SumW'(prod_i[2*k+1].im);
        assign enable   = valid_i;
      end else begin : gen_inner
        assign left_re  = re_q[l-1][2*k];
        assign left_im  = im_q[l-1][2*k];
        assign right_re = re_q[l-1][2*k+1];
        assign right_im = im_q[l-1][2*k+1];
        assign enable   = valid_q[l-1];
      end

      always_ff @(posedge clk_i) begin
        if (enable) begin
          re_q[l][k] <= left_re + right_re;
          im_q[l][k] <= left_im + right_im;
        end
      end
    end
  end

  assign valid_o  = valid_q[Levels-1];
  assign sum_re_o = re_q[Levels-1][0];
  assign sum_im_o = im_q[Levels-1][0];

  `CFI_ASSERT_KNOWN(TreeValidKnown, valid_o)

endmodule
