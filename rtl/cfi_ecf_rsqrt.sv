`include "cfi_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module cfi_ecf_rsqrt #(
    parameter  int unsigned InW     = 66,
    localparam int unsigned MantW   = 26,
    localparam int unsigned ExpW    = 8,
    localparam int unsigned Latency = 10
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic        [  InW-1:0] x_i,
    output logic                    valid_o,
    output logic        [MantW-1:0] mant_o,
    output logic signed [ ExpW-1:0] exp_o
);

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign mant_o  = '0;
  assign exp_o   = '0;

  `CFI_ASSERT_KNOWN(RsqrtValidKnown, valid_o)

endmodule
