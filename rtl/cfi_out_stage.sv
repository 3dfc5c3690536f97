`include "cfi_assert.svh"

// output queue and beat register of a unit whose pipeline runs on credits
module cfi_out_stage
  import cfi_pkg::*;
#(
    parameter  int unsigned MarkW = 7,
    parameter  int unsigned DataW = 48,
    parameter  int unsigned Depth = 16,
    localparam int unsigned BeatW = MarkW + $bits(cfi_ctx_t) + DataW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 reserve_i,
    output logic                 credit_o,
    input  logic                 push_i,
    input  logic     [MarkW-1:0] push_mark_i,
    input  logic                 push_release_i,
    input  logic     [DataW-1:0] push_data_i,
    input  logic                 ctx_valid_i,
    input  cfi_ctx_t             ctx_i,
    output logic                 ctx_pop_o,
    output logic                 m_valid_o,
    input  logic                 m_ready_i,
    output logic     [BeatW-1:0] m_beat_o
);

  localparam int unsigned CreditW = $clog2(Depth + 1);

  typedef struct packed {
    logic release_ctx;
    logic [MarkW-1:0] mark;
    logic [DataW-1:0] data;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic pop;
  logic empty;
  logic full;
  logic [CreditW-1:0] count;
  logic [CreditW-1:0] credit_q;
  logic valid_q;
  logic [BeatW-1:0] beat_q;

  assign push_entry = '{release_ctx: push_release_i, mark: push_mark_i, data: push_data_i};

  cfi_fifo #(
      .Width($bits(entry_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_entry),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (empty),
      .full_o     (full),
      .count_o    (count)
  );

  // every entry was reserved by a credit before its beat entered the pipeline
  assign pop = !empty && (!valid_q || m_ready_i);
  assign ctx_pop_o = pop && head.release_ctx;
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
      beat_q <= {head.mark, ctx_i, head.data};
    end
  end

  assign m_valid_o = valid_q;
  assign m_beat_o  = beat_q;

  `CFI_ASSERT_KNOWN(OutStageValidKnown, m_valid_o)
  `CFI_ASSERT_HANDSHAKE(OutStageBeat, m_valid_o, m_ready_i, m_beat_o)
  `CFI_ASSERT(OutStageReserve, reserve_i |-> credit_o)
  `CFI_ASSERT(OutStageCredit, credit_q <= CreditW'(Depth))
  `CFI_ASSERT(OutStageRoom, push_i |-> !full || pop)
  `CFI_ASSERT(OutStageCount, count <= CreditW'(Depth))
  `CFI_ASSERT(OutStageContext, pop |-> ctx_valid_i)

endmodule
