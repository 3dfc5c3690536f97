`include "cfi_assert.svh"

module cfi_das_lane_sqrt
  import cfi_das_pkg::*;
#(
    parameter  int unsigned InW    = SumSquareW,
    localparam int unsigned Stages = (InW + 5) / 4,
    localparam int unsigned OpW    = 4 * Stages,
    localparam int unsigned OutW   = 2 * Stages
) (
    input  logic            clk_i,
    input  logic [ InW-1:0] square_i,
    output logic [OutW-1:0] root_o
);

  localparam int unsigned RemW = OutW + 1;
  localparam int unsigned TrialW = RemW + 5;

  // partial root, remainder and the operand bits still to come, zero-extended between stages
  logic [OutW-1:0] root[Stages+1];
  logic [RemW-1:0] rem[Stages+1];
  logic [OpW-1:0] operand[Stages+1];

  assign root[0] = '0;
  assign rem[0] = '0;
  assign operand[0] = OpW'({square_i, 2'b00});

  // radix 4: two root bits a stage, the three trial subtractions side by side
  for (genvar k = 0; k < Stages; k++) begin : gen_stage
    localparam int unsigned RootBits = 2 * (k + 1);
    localparam int unsigned RemBits = RootBits + 1;
    localparam int unsigned RestBits = OpW - 4 * (k + 1);

    logic [TrialW-1:0] shifted;
    logic [TrialW-1:0] root8;
    logic [TrialW-1:0] root16;
    logic [TrialW-1:0] trial1;
    logic [TrialW-1:0] trial2;
    logic [TrialW-1:0] trial3;
    logic [1:0] digit;
    logic [TrialW-1:0] rem_next;
    logic [RootBits-1:0] root_q;
    logic [RemBits-1:0] rem_q;

    assign shifted = {1'b0, rem[k], operand[k][OpW-1-4*k-:4]};
    assign root8   = TrialW'(root[k]) << 3;
    assign root16  = TrialW'(root[k]) << 4;
    assign trial1  = shifted - root8 - TrialW'(1);
    assign trial2  = shifted - root16 - TrialW'(4);
    assign trial3  = shifted - root16 - root8 - TrialW'(9);

    always_comb begin
      if (!trial3[TrialW-1]) begin
        digit = 2'd3;
        rem_next = trial3;
      end else if (!trial2[TrialW-1]) begin
        digit = 2'd2;
        rem_next = trial2;
      end else if (!trial1[TrialW-1]) begin
        digit = 2'd1;
        rem_next = trial1;
      end else begin
        digit = 2'd0;
        rem_next = shifted;
      end
    end

    always_ff @(posedge clk_i) begin
      root_q <= RootBits'({root[k], digit});
      rem_q  <= rem_next[RemBits-1:0];
    end

    // the remainder never exceeds twice the root, so its top bits are always zero
    logic unused_rem;
    assign unused_rem = ^rem_next[TrialW-1:RemBits];

    assign root[k+1]  = OutW'(root_q);
    assign rem[k+1]   = RemW'(rem_q);

    if (RestBits > 0) begin : gen_rest
      logic [RestBits-1:0] rest_q;

      always_ff @(posedge clk_i) begin
        rest_q <= operand[k][RestBits-1:0];
      end

      assign operand[k+1] = OpW'(rest_q);
    end else begin : gen_last
      assign operand[k+1] = '0;
    end
  end

  // the result is floor(sqrt(4 * square_i)), and its lowest bit rounds the root of square_i to nearest
  assign root_o = root[Stages];

endmodule
