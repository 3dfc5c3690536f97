`include "cfi_assert.svh"

// output queue and beat register of the filter, filled on credits
module cfi_ecf_flt_out
  import cfi_ecf_pkg::*;
#(
    parameter int unsigned Depth = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               reserve_i,
    output logic               credit_o,
    input  logic               push_i,
    input  cfi_ecf_filt_beat_t push_beat_i,
    output logic               m_valid_o,
    input  logic               m_ready_i,
    output cfi_ecf_filt_beat_t m_beat_o
);

  localparam int unsigned CreditW = $clog2(Depth + 1);

  cfi_ecf_filt_beat_t head;
  logic pop;
  logic empty;
  logic full;
  logic [CreditW-1:0] count;
  logic [CreditW-1:0] credit_q;
  logic valid_q;
  cfi_ecf_filt_beat_t beat_q;

  cfi_fifo #(
      .Width($bits(cfi_ecf_filt_beat_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_beat_i),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (empty),
      .full_o     (full),
      .count_o    (count)
  );

  // every entry was reserved by a credit when its sample was issued
  assign pop = !empty && (!valid_q || m_ready_i);
  assign credit_o = (credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      credit_q <= CreditW'(Depth);
    end else begin
      if (pop) begin
        valid_q <= 1'b1;
      end else if (m_ready_i) begin
        valid_q <= 1'b0;
      end
      credit_q <= credit_q - CreditW'(reserve_i) + CreditW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      beat_q <= head;
    end
  end

  assign m_valid_o = valid_q;
  assign m_beat_o  = beat_q;

  `CFI_ASSERT_KNOWN(FltOutValidKnown, m_valid_o)
  `CFI_ASSERT_HANDSHAKE(FltOutBeat, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(FltOutReserve, reserve_i |-> credit_o)
  `CFI_ASSERT(FltOutCredit, credit_q <= CreditW'(Depth))
  `CFI_ASSERT(FltOutRoom, push_i |-> !full || pop)
  `CFI_ASSERT(FltOutCount, 32'(count) + 32'(credit_q) <= Depth)

endmodule
