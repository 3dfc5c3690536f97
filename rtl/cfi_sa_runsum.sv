`include "cfi_assert.svh"

// running sum of one component, carry split at bit AxLoW
module cfi_sa_runsum
  import cfi_sa_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              step_i,
    input  logic              clear_i,
    input  logic [AxSumW-1:0] enter_i,
    input  logic [AxSumW-1:0] leave_i,
    output logic [AxSumW-1:0] sum_o
);

  logic step1_q;
  logic step2_q;
  logic clear1_q;
  logic clear2_q;

  logic [AxLoW:0] diff_lo_d;
  logic [AxLoW-1:0] diff_lo_q;
  logic borrow_q;
  logic [AxHiW-1:0] enter_hi_q;
  logic [AxHiW-1:0] leave_hi_q;

  logic [AxLoW:0] acc_lo_d;
  logic [AxLoW-1:0] acc_lo_q;
  logic carry_q;
  logic [AxHiW-1:0] diff_hi_q;

  logic [AxHiW-1:0] acc_hi_q;
  logic [AxLoW-1:0] sum_lo_q;

  // step valid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step1_q  <= 1'b0;
      step2_q  <= 1'b0;
      clear1_q <= 1'b0;
      clear2_q <= 1'b0;
    end else begin
      step1_q  <= step_i;
      step2_q  <= step1_q;
      clear1_q <= clear_i;
      clear2_q <= clear1_q;
    end
  end

  // difference, low part
  assign diff_lo_d = {1'b0, enter_i[AxLoW-1:0]} - {1'b0, leave_i[AxLoW-1:0]};

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      diff_lo_q  <= diff_lo_d[AxLoW-1:0];
      borrow_q   <= diff_lo_d[AxLoW];
      enter_hi_q <= enter_i[AxSumW-1:AxLoW];
      leave_hi_q <= leave_i[AxSumW-1:AxLoW];
    end
  end

  // accumulator low part and difference high part
  assign acc_lo_d = {1'b0, clear1_q ? '0 : acc_lo_q} + {1'b0, diff_lo_q};

  always_ff @(posedge clk_i) begin
    if (step1_q) begin
      acc_lo_q  <= acc_lo_d[AxLoW-1:0];
      carry_q   <= acc_lo_d[AxLoW];
      diff_hi_q <= enter_hi_q - leave_hi_q - AxHiW'(borrow_q);
    end
  end

  // accumulator high part
  always_ff @(posedge clk_i) begin
    if (step2_q) begin
      acc_hi_q <= (clear2_q ? '0 : acc_hi_q) + diff_hi_q + AxHiW'(carry_q);
      sum_lo_q <= acc_lo_q;
    end
  end

  assign sum_o = {acc_hi_q, sum_lo_q};

  `CFI_ASSERT(RunsumClearOnStep, clear_i |-> step_i)

endmodule
