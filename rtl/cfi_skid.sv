`include "cfi_assert.svh"

// two-entry input buffer that registers ready towards the upstream unit
module cfi_skid #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             s_valid_i,
    output logic             s_ready_o,
    input  logic [Width-1:0] s_data_i,
    output logic             m_valid_o,
    input  logic             m_ready_i,
    output logic [Width-1:0] m_data_o
);

  logic [Width-1:0] main_q;
  logic [Width-1:0] spare_q;
  logic main_valid_q;
  logic spare_valid_q;
  logic ready_q;

  logic accept;
  logic take;

  assign accept = s_valid_i && ready_q;
  assign take   = main_valid_q && m_ready_i;

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      if (!main_valid_q || take) begin
        main_valid_q <= spare_valid_q || accept;
        spare_valid_q <= 1'b0;
        ready_q <= 1'b1;
      end else if (accept) begin
        spare_valid_q <= 1'b1;
        ready_q <= 1'b0;
      end
    end
  end

  // data, no reset
  always_ff @(posedge clk_i) begin
    if (!main_valid_q || take) begin
      main_q <= spare_valid_q ? spare_q : s_data_i;
    end
    if (accept && main_valid_q && !take) begin
      spare_q <= s_data_i;
    end
  end

  assign s_ready_o = ready_q;
  assign m_valid_o = main_valid_q;
  assign m_data_o  = main_q;

  `CFI_ASSERT(SkidNoOverflow, accept |-> !spare_valid_q)
  `CFI_ASSERT_HANDSHAKE(SkidOut, m_valid_o, m_ready_i, m_data_o)

endmodule
