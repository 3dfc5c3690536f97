`include "cfi_assert.svh"

// datapath shift register without reset
module cfi_est_delay #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Depth-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i) begin
    stage_q[0] <= data_i;
    for (int unsigned k = 1; k < Depth; k++) begin
      stage_q[k] <= stage_q[k-1];
    end
  end

  assign data_o = stage_q[Depth-1];

endmodule
