`include "cfi_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module cfi_ecf_jacobi
  import cfi_ecf_pkg::*;
#(
    localparam int unsigned HW    = 32,
    localparam int unsigned HFrac = 6
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          h_write_i,
    input  logic         [VectorIdxW-1:0]                                 h_row_i,
    input  logic         [VectorIdxW-1:0]                                 h_col_i,
    input  logic signed  [        HW-1:0]                                 h_re_i,
    input  logic signed  [        HW-1:0]                                 h_im_i,
    input  logic                                                          start_i,
    input  logic         [VectorsMax-1:0]                                 zero_i,
    input  logic         [     RitzW-1:0]                                 trace_i,
    input  cfi_ecf_cfg_t                                                  cfg_i,
    output logic                                                          busy_o,
    output logic                                                          done_o,
    output logic         [VectorsMax-1:0][VectorsMax-1:0][BasisWordW-1:0] q_o,
    output logic         [VectorsMax-1:0][VectorIdxW-1:0]                 order_o,
    output logic         [VectorsMax-1:0][     RitzW-1:0]                 ritz_o,
    output logic         [  VectorsW-1:0]                                 zero_count_o,
    output logic         [     RankW-1:0]                                 rank_o
);

  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= start_i;
    end
  end

  assign busy_o = busy_q;
  assign done_o = busy_q;
  assign q_o = '0;
  assign order_o = '0;
  assign ritz_o = '0;
  assign zero_count_o = '0;
  assign rank_o = '0;

  `CFI_ASSERT(JacobiStartIdle, start_i |-> !busy_o)

endmodule
