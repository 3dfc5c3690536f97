`include "cfi_assert.svh"

module cfi_sa_lateral
  import cfi_pkg::*;
  import cfi_sa_pkg::*;
#(
    parameter  int unsigned Credits = 8,
    localparam int unsigned CreditW = $clog2(Credits + 1)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          head_valid_i,
    input  cfi_sa_entry_t head_i,
    output logic          head_pop_o,
    input  logic          credit_return_i,
    output logic          push_o,
    output cfi_sa_out_t   entry_o
);

  localparam int unsigned Components = 3;
  localparam int unsigned AddrW = $clog2(LineBufDepth);
  localparam int unsigned TailDepth = 4;
  localparam int unsigned TailCountW = $clog2(TailDepth + 1);

  typedef enum logic [2:0] {
    OpNone,
    OpLine,
    OpFlush,
    OpClose
  } op_e;


  typedef struct packed {
    logic use_older;
    logic use_enter;
    logic pop;
    logic first_gate;
    logic last_gate;
    logic [GateIdxW-1:0] gate;
    logic [LineW-1:0] line;
    cfi_sa_axial_t enter;
  } op_t;

  // segment and flush state
  logic newer_valid_q;
  logic older_valid_q;
  cfi_sa_line_t newer_line_q;
  logic flush_active_q;
  logic [GateW-1:0] flush_ptr_q;
  logic flush_older_q;
  cfi_sa_line_t flush_line_q;
  logic [TailCountW-1:0] tail_count_q;
  logic [CreditW-1:0] credit_q;

  // read pipeline
  op_e kind1_q;
  op_e kind2_q;
  op_e kind3_q;
  op_e kind4_q;
  op_t op1_q;
  op_t op2_q;
  op_t op3_q;
  cfi_sa_word_t read_q;

  // line buffer port
  logic ram_req_q;
  logic ram_we_q;
  logic [AddrW-1:0] ram_addr_q;
  cfi_sa_word_t ram_wdata_q;
  cfi_sa_word_t ram_rdata;

  cfi_sram_1p #(
      .Depth(LineBufDepth),
      .Width(LineBufW)
  ) u_line_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // port schedule
  logic write_slot;
  logic head_data;
  logic head_token;
  logic flush_busy;
  logic credit_ok;
  logic line_done;
  logic frame_done;
  logic address_free;
  logic write_go;
  logic line_go;
  logic token_go;
  logic flush_go;
  logic tail_go;
  logic tail_push;
  logic tail_full;
  logic flush_last;

  assign write_slot = (kind3_q == OpLine);
  assign head_data = head_valid_i && !head_i.token;
  assign head_token = head_valid_i && head_i.token;
  assign flush_busy = flush_active_q || (tail_count_q != '0);
  assign tail_full = (tail_count_q == TailCountW'(TailDepth));
  assign credit_ok = (credit_q != '0);
  assign line_done = head_i.last_gate;
  assign frame_done = line_done && head_i.line.frame_end;
  assign flush_last = (flush_ptr_q == flush_line_q.gates - 1'b1);

  // a first line may only overwrite words that the flush has already read
  assign address_free = !flush_active_q || (GateW'(head_i.gate) < flush_ptr_q) ||
                        (GateW'(head_i.gate) >= flush_line_q.gates);

  assign write_go = head_data && !newer_valid_q && !write_slot && address_free &&
                    !(frame_done && flush_busy);
  assign line_go = head_data && newer_valid_q && !write_slot && !flush_busy && credit_ok;
  // a token with no line to flush at most queues a frame-close token, so it need not wait for a
  // running flush
  assign token_go = head_token && (newer_valid_q ? !flush_busy : !(head_i.close && tail_full));
  assign flush_go = flush_active_q && !write_slot && !write_go && credit_ok;
  assign tail_go = !flush_active_q && (tail_count_q != '0) && credit_ok;
  assign tail_push = (token_go && head_i.close) || ((write_go || line_go) && frame_done);

  assign head_pop_o = write_go || line_go || token_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_valid_q <= 1'b0;
      older_valid_q <= 1'b0;
      newer_line_q <= '0;
      flush_active_q <= 1'b0;
      flush_ptr_q <= '0;
      flush_older_q <= 1'b0;
      flush_line_q <= '0;
      tail_count_q <= '0;
      credit_q <= CreditW'(Credits);
    end else begin
      credit_q <= credit_q - CreditW'(line_go || flush_go || tail_go) + CreditW'(credit_return_i);

      // segment bookkeeping at the end of every line
      if ((write_go || line_go) && line_done) begin
        if (head_i.line.frame_end) begin
          newer_valid_q <= 1'b0;
          older_valid_q <= 1'b0;
          flush_active_q <= 1'b1;
          flush_ptr_q <= '0;
          flush_older_q <= newer_valid_q;
          flush_line_q <= head_i.line;
        end else begin
          newer_valid_q <= 1'b1;
          older_valid_q <= newer_valid_q;
          newer_line_q  <= head_i.line;
        end
      end

      // a slot token closes the segment
      if (token_go) begin
        newer_valid_q <= 1'b0;
        older_valid_q <= 1'b0;
        if (newer_valid_q) begin
          flush_active_q <= 1'b1;
          flush_ptr_q <= '0;
          flush_older_q <= older_valid_q;
          flush_line_q <= newer_line_q;
        end
      end

      if (flush_go) begin
        flush_ptr_q <= flush_ptr_q + 1'b1;
        if (flush_last) begin
          flush_active_q <= 1'b0;
        end
      end

      // frame-close tokens leave in order after the flush
      tail_count_q <= tail_count_q + TailCountW'(tail_push) - TailCountW'(tail_go);
    end
  end

  // operation entering the read pipeline
  op_e kind;
  op_t op;

  always_comb begin
    kind = OpNone;
    op   = '0;
    if (line_go) begin
      kind = OpLine;
      op.use_older = (newer_line_q.lateral >= LateralW'(2)) && older_valid_q;
      op.use_enter = (newer_line_q.lateral == LateralW'(3));
      op.pop = line_done && newer_line_q.group_end && !newer_line_q.frame_end;
      op.first_gate = head_i.first_gate;
      op.last_gate = head_i.last_gate;
      op.gate = head_i.gate;
      op.line = newer_line_q.line;
      op.enter = head_i.axial;
    end else if (flush_go) begin
      kind = OpFlush;
      op.use_older = (flush_line_q.lateral >= LateralW'(2)) && flush_older_q;
      op.pop = flush_last && flush_line_q.group_end && !flush_line_q.frame_end;
      op.first_gate = (flush_ptr_q == '0);
      op.last_gate = flush_last;
      op.gate = GateIdxW'(flush_ptr_q);
      op.line = flush_line_q.line;
    end else if (tail_go) begin
      kind = OpClose;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind1_q   <= OpNone;
      kind2_q   <= OpNone;
      kind3_q   <= OpNone;
      ram_req_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      kind1_q   <= kind;
      kind2_q   <= kind1_q;
      kind3_q   <= kind2_q;
      ram_req_q <= write_slot || write_go || line_go || flush_go;
      ram_we_q  <= write_slot || write_go;
    end
  end

  always_ff @(posedge clk_i) begin
    op1_q <= op;
    op2_q <= op1_q;
    op3_q <= op2_q;
    if (write_slot) begin
      ram_addr_q  <= AddrW'(op3_q.gate);
      ram_wdata_q <= '{newer: op3_q.enter, older: read_q.newer};
    end else if (write_go || line_go) begin
      ram_addr_q  <= AddrW'(head_i.gate);
      ram_wdata_q <= '{newer: head_i.axial, older: '0};
    end else begin
      ram_addr_q <= AddrW'(flush_ptr_q);
    end
    if ((kind2_q == OpLine) || (kind2_q == OpFlush)) begin
      read_q <= ram_rdata;
    end
  end

  // lateral sum, carry save then the low half
  function automatic logic [SumW-1:0] widen(logic [AxSumW-1:0] value, logic is_signed);
    return {{(SumW - AxSumW) {is_signed && value[AxSumW-1]}}, value};
  endfunction

  logic [AxSumW-1:0] newer_part[Components];
  logic [AxSumW-1:0] older_part[Components];
  logic [AxSumW-1:0] enter_part[Components];
  logic [SumLoW-1:0] sum_lo_q[Components];
  logic carry_q[Components];
  logic [SumHiW-1:0] save_hi_q[Components];
  logic [SumHiW-1:0] shift_hi_q[Components];
  logic [SumW-1:0] sum[Components];

  assign newer_part[0] = read_q.newer.r0;
  assign newer_part[1] = read_q.newer.r1_re;
  assign newer_part[2] = read_q.newer.r1_im;
  assign older_part[0] = read_q.older.r0;
  assign older_part[1] = read_q.older.r1_re;
  assign older_part[2] = read_q.older.r1_im;
  assign enter_part[0] = op3_q.enter.r0;
  assign enter_part[1] = op3_q.enter.r1_re;
  assign enter_part[2] = op3_q.enter.r1_im;

  for (genvar c = 0; c < Components; c++) begin : gen_component
    logic [SumW-1:0] a;
    logic [SumW-1:0] b;
    logic [SumW-1:0] d;
    logic [SumW-1:0] save;
    logic [SumW-2:0] majority;
    logic [SumW-1:0] shift;
    logic [SumLoW:0] low;

    assign a = widen(newer_part[c], c != 0);
    assign b = op3_q.use_older ? widen(older_part[c], c != 0) : '0;
    assign d = op3_q.use_enter ? widen(enter_part[c], c != 0) : '0;
    assign save = a ^ b ^ d;
    assign majority = (a[SumW-2:0] & b[SumW-2:0]) | (a[SumW-2:0] & d[SumW-2:0]) |
        (b[SumW-2:0] & d[SumW-2:0]);
    assign shift = {majority, 1'b0};
    assign low = {1'b0, save[SumLoW-1:0]} + {1'b0, shift[SumLoW-1:0]};

    always_ff @(posedge clk_i) begin
      sum_lo_q[c] <= low[SumLoW-1:0];
      carry_q[c] <= low[SumLoW];
      save_hi_q[c] <= save[SumW-1:SumLoW];
      shift_hi_q[c] <= shift[SumW-1:SumLoW];
    end

    assign sum[c] = {save_hi_q[c] + shift_hi_q[c] + SumHiW'(carry_q[c]), sum_lo_q[c]};
  end

  // tap count and markers of the result
  logic [TapW-1:0] taps_q;
  logic pop4_q;
  logic first4_q;
  logic last4_q;
  logic [LineW-1:0] line4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind4_q <= OpNone;
    end else begin
      kind4_q <= kind3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    pop4_q <= op3_q.pop;
    first4_q <= op3_q.first_gate;
    last4_q <= op3_q.last_gate;
    line4_q <= op3_q.line;
    taps_q <= TapW'(read_q.newer.taps) * (TapW'(1) + TapW'(op3_q.use_older) + TapW'(op3_q.use_enter));
  end

  assign push_o = (kind4_q != OpNone);

  always_comb begin
    entry_o = '0;
    entry_o.pop = pop4_q || (kind4_q == OpClose);
    entry_o.mark.token = (kind4_q == OpClose);
    if ((kind4_q == OpLine) || (kind4_q == OpFlush)) begin
      entry_o.mark.first_gate = first4_q;
      entry_o.mark.last_gate = last4_q;
      entry_o.line = line4_q;
      entry_o.result.r0 = sum[0];
      entry_o.result.r1_re = sum[1];
      entry_o.result.r1_im = sum[2];
      entry_o.result.taps = taps_q;
    end
  end

  `CFI_ASSERT(LateralPortOnce, $onehot0({write_slot, write_go, line_go, flush_go}))
  `CFI_ASSERT(LateralTailBound, tail_push |-> !tail_full || tail_go)
  `CFI_ASSERT(LateralPipeOnce, $onehot0({line_go, flush_go, tail_go}))
  `CFI_ASSERT(LateralCreditBound, credit_q <= CreditW'(Credits))
  `CFI_ASSERT(
      LateralFlushAhead,
      write_go && flush_active_q |-> (GateW'(head_i.gate) < flush_ptr_q) || (GateW'(head_i.gate) >= flush_line_q.gates))
  `CFI_ASSERT(LateralReadData, (kind2_q == OpLine) || (kind2_q == OpFlush) |-> !$isunknown
                               (ram_rdata))

endmodule
