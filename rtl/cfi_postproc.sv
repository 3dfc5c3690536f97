`include "cfi_assert.svh"

module cfi_postproc
  import cfi_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          s_valid_i,
    output logic          s_ready_o,
    input  cfi_est_beat_t s_beat_i,
    output logic          flash_line_o,
    output logic          m_valid_o,
    input  logic          m_ready_i,
    output cfi_rec_beat_t m_beat_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned DescDepth = 4;
  localparam int unsigned DescIdxW = 2;
  localparam int unsigned DescPtrW = DescIdxW + 1;
  localparam int unsigned CtxDepth = 4;
  localparam int unsigned CtxIdxW = 2;
  localparam int unsigned CtxPtrW = CtxIdxW + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [LineW-1:0] line;
    logic [GateIdxW-1:0] last_gate;
    logic bank;
    logic flash;
    logic token;
  } line_desc_t;

  typedef struct packed {
    cfi_line_mark_t mark;
    logic [LineW-1:0] line;
    logic [RecordW-1:0] record;
  } out_entry_t;

  // input buffer
  logic in_valid;
  logic in_ready;
  logic in_take;
  cfi_est_beat_t in_beat;

  cfi_skid #(
      .Width($bits(cfi_est_beat_t))
  ) u_skid (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .s_valid_i(s_valid_i),
      .s_ready_o(s_ready_o),
      .s_data_i (s_beat_i),
      .m_valid_o(in_valid),
      .m_ready_i(in_ready),
      .m_data_o (in_beat)
  );

  // line state on the write side
  cfi_ctx_t ctx_q;
  logic [LineW-1:0] line_q;
  logic [GateIdxW-1:0] gate_q;
  logic write_bank_q;
  logic in_line_q;
  logic write_bank_free;

  // line descriptors
  line_desc_t desc_q[DescDepth];
  logic [DescPtrW-1:0] desc_wr_q;
  logic [DescPtrW-1:0] desc_issue_q;
  logic [DescPtrW-1:0] desc_count;
  logic desc_push;

  // contexts, held until the first beat of their line or the token leaves
  cfi_ctx_t ctx_queue_q[CtxDepth];
  logic [CtxPtrW-1:0] ctx_wr_q;
  logic [CtxPtrW-1:0] ctx_out_q;
  logic [CtxPtrW-1:0] ctx_count;
  logic ctx_retire;
  logic ctx_retire_beat;

  // record banks
  logic [Banks-1:0] bank_full_q;
  logic [Banks-1:0] bank_req;
  logic [Banks-1:0] bank_we;
  logic [GateIdxW-1:0] bank_addr[Banks];
  logic [RecordW-1:0] bank_rdata[Banks];

  // write stage
  logic s1_valid_q;
  logic s1_token_q;
  logic s1_first_q;
  logic s1_last_q;
  logic s1_bank_q;
  logic s1_hot_q;
  logic [GateIdxW-1:0] s1_addr_q;
  logic [RecordW-1:0] s1_record_q;
  logic s1_push;
  logic [GateW-1:0] hot_count_q;
  logic [GateW-1:0] hot_count;
  logic flash;
  logic flash_line_q;

  // thresholds
  logic [PowerW-1:0] power_thresh;
  logic [VarW-1:0] var_thresh;
  logic [VelLimitW-1:0] vel_limit;
  logic [PowerW-1:0] tissue_power;
  logic [PowerW-1:0] flash_power;
  logic [GateW-1:0] gates;
  logic [PhaseW-1:0] phase_mag;
  logic pass_power;
  logic pass_variance;
  logic reject;
  logic flow;
  logic hot;
  logic [RecordW-1:0] record;
  logic [GateIdxW-1:0] gate;

  always_comb begin
    if (in_beat.mark.first_gate) begin
      power_thresh = in_beat.ctx.cfg.power_thresh;
      var_thresh = in_beat.ctx.cfg.var_thresh;
      vel_limit = in_beat.ctx.cfg.vel_limit;
      tissue_power = in_beat.ctx.cfg.tissue_power;
      flash_power = in_beat.ctx.cfg.flash_power;
      gates = in_beat.ctx.cfg.gates;
    end else begin
      power_thresh = ctx_q.cfg.power_thresh;
      var_thresh = ctx_q.cfg.var_thresh;
      vel_limit = ctx_q.cfg.vel_limit;
      tissue_power = ctx_q.cfg.tissue_power;
      flash_power = ctx_q.cfg.flash_power;
      gates = ctx_q.cfg.gates;
    end
  end
  assign phase_mag = in_beat.est.phase[PhaseW-1] ? PhaseW'(-in_beat.est.phase)
                                                 : PhaseW'(in_beat.est.phase);
  assign pass_power = in_beat.est.power >= power_thresh;
  assign pass_variance = in_beat.est.variance <= var_thresh;
  assign reject = (phase_mag <= vel_limit) && (in_beat.est.power >= tissue_power);
  assign flow = pass_power && pass_variance && !reject;
  assign hot = in_beat.est.power >= flash_power;

  always_comb begin
    record = '0;
    record[RecPhaseLsb+:PhaseW] = in_beat.est.phase;
    record[RecPowerLsb+:PowerW] = in_beat.est.power;
    record[RecVarLsb+:VarW] = in_beat.est.variance;
    record[RecFlowBit] = flow;
  end

  assign gate = in_beat.mark.first_gate ? '0 : gate_q;

  // take a beat when its bank is free and a descriptor slot is left for it
  assign desc_count = desc_wr_q - desc_issue_q;
  assign ctx_count = ctx_wr_q - ctx_out_q;
  assign s1_push = s1_valid_q && (s1_last_q || s1_token_q);
  assign in_ready = (!(in_beat.mark.token || in_beat.mark.last_gate) ||
                     ((desc_count + DescPtrW'(s1_push) < DescPtrW'(DescDepth)) &&
                      (ctx_count + CtxPtrW'(s1_push) < CtxPtrW'(CtxDepth))))
                 && (in_beat.mark.token || write_bank_free);
  assign in_take = in_valid && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
      write_bank_q <= 1'b0;
      in_line_q <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_take;
      if (in_take && !in_beat.mark.token) begin
        gate_q <= gate + 1'b1;
        in_line_q <= !in_beat.mark.last_gate;
        if (in_beat.mark.last_gate) begin
          write_bank_q <= !write_bank_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take && (in_beat.mark.first_gate || in_beat.mark.token)) begin
      ctx_q <= in_beat.ctx;
    end
    if (in_take && in_beat.mark.first_gate) begin
      line_q <= in_beat.line;
    end
    if (in_take) begin
      s1_token_q <= in_beat.mark.token;
      s1_first_q <= in_beat.mark.first_gate;
      s1_last_q <= in_beat.mark.last_gate;
      s1_bank_q <= write_bank_q;
      s1_hot_q <= hot;
      s1_addr_q <= gate;
      s1_record_q <= record;
    end
  end

  // flash count
  assign hot_count = (s1_first_q ? '0 : hot_count_q) + GateW'(s1_hot_q);
  assign flash = (ctx_q.cfg.flash_count != '0) && (hot_count >= ctx_q.cfg.flash_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_count_q  <= '0;
      flash_line_q <= 1'b0;
    end else begin
      if (s1_valid_q && !s1_token_q) begin
        hot_count_q <= hot_count;
      end
      flash_line_q <= s1_valid_q && s1_last_q && !s1_token_q && flash;
    end
  end

  assign flash_line_o = flash_line_q;

  // descriptor push at the line end or token
  assign desc_push = s1_push;

  always_ff @(posedge clk_i) begin
    if (desc_push) begin
      ctx_queue_q[ctx_wr_q[CtxIdxW-1:0]] <= ctx_q;
      desc_q[desc_wr_q[DescIdxW-1:0]] <= '{
          line: line_q,
          last_gate: s1_addr_q,
          bank: s1_bank_q,
          flash: flash && !s1_token_q,
          token: s1_token_q
      };
    end
  end

  // read issue
  logic issue_token;
  logic issue_bank;
  logic issue_flash;
  logic [LineW-1:0] issue_line;
  logic [GateIdxW-1:0] issue_last_gate;
  logic issue_pending;
  logic issue_credit;
  logic issue;
  logic issue_last;
  logic [GateIdxW-1:0] read_addr_q;

  logic a_valid_q;
  logic a_token_q;
  logic a_first_q;
  logic a_last_q;
  logic a_bank_q;
  logic a_flash_q;
  logic [LineW-1:0] a_line_q;
  logic b_valid_q;
  logic b_token_q;
  logic b_first_q;
  logic b_last_q;
  logic b_bank_q;
  logic b_flash_q;
  logic [LineW-1:0] b_line_q;
  logic [RecordW-1:0] b_rdata_q[Banks];

  logic out_empty;
  logic out_full;
  logic [OutCountW-1:0] out_count;
  logic out_pop;
  out_entry_t out_push_entry;
  out_entry_t out_head;

  assign issue_token = desc_q[desc_issue_q[DescIdxW-1:0]].token;
  assign issue_bank = desc_q[desc_issue_q[DescIdxW-1:0]].bank;
  assign issue_flash = desc_q[desc_issue_q[DescIdxW-1:0]].flash;
  assign issue_last_gate = desc_q[desc_issue_q[DescIdxW-1:0]].last_gate;
  assign issue_line = desc_q[desc_issue_q[DescIdxW-1:0]].line;
  assign issue_pending = desc_issue_q != desc_wr_q;
  assign issue_credit = (out_count + OutCountW'(a_valid_q) + OutCountW'(b_valid_q))
                      < OutCountW'(OutDepth);
  assign issue = issue_pending && issue_credit;
  assign issue_last = issue_token || (read_addr_q == issue_last_gate);

  // the last read of a bank frees it for the write side in the same cycle
  assign write_bank_free = !bank_full_q[write_bank_q]
                        || (issue && issue_last && !issue_token && (issue_bank == write_bank_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q <= '0;
      desc_issue_q <= '0;
      ctx_wr_q <= '0;
      ctx_out_q <= '0;
      read_addr_q <= '0;
      bank_full_q <= '0;
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (desc_push) begin
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (desc_push) begin
        ctx_wr_q <= ctx_wr_q + 1'b1;
      end
      if (ctx_retire) begin
        ctx_out_q <= ctx_out_q + 1'b1;
      end
      if (issue) begin
        read_addr_q <= issue_last ? '0 : read_addr_q + 1'b1;
        if (issue_last) begin
          desc_issue_q <= desc_issue_q + 1'b1;
        end
      end

      // a bank is handed back once its last read is issued
      if (issue && issue_last && !issue_token) begin
        bank_full_q[issue_bank] <= 1'b0;
      end
      if (s1_valid_q && s1_last_q && !s1_token_q) begin
        bank_full_q[s1_bank_q] <= 1'b1;
      end

      a_valid_q <= issue;
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      a_token_q <= issue_token;
      a_first_q <= !issue_token && (read_addr_q == '0);
      a_last_q  <= !issue_token && issue_last;
      a_bank_q  <= issue_bank;
      a_flash_q <= issue_flash;
      a_line_q  <= issue_line;
    end
    if (a_valid_q) begin
      b_token_q <= a_token_q;
      b_first_q <= a_first_q;
      b_last_q  <= a_last_q;
      b_bank_q  <= a_bank_q;
      b_flash_q <= a_flash_q;
      b_line_q  <= a_line_q;
    end
    for (int b = 0; b < Banks; b++) begin
      if (a_valid_q && !a_token_q && (a_bank_q == 1'(b))) begin
        b_rdata_q[b] <= bank_rdata[b];
      end
    end
  end

  // record banks
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic write_req;
    logic read_req;

    assign write_req = s1_valid_q && !s1_token_q && (s1_bank_q == 1'(b));
    assign read_req = issue && !issue_token && (issue_bank == 1'(b));
    assign bank_req[b] = write_req || read_req;
    assign bank_we[b] = write_req;
    assign bank_addr[b] = write_req ? s1_addr_q : read_addr_q;

    cfi_sram_1p #(
        .Depth(GateMax),
        .Width(RecordW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(s1_record_q),
        .rdata_o(bank_rdata[b])
    );

    `CFI_ASSERT(BankOnePort, !(write_req && read_req))
  end

  // output queue
  always_comb begin
    out_push_entry.mark.token = b_token_q;
    out_push_entry.mark.first_gate = b_first_q;
    out_push_entry.mark.last_gate = b_last_q;
    out_push_entry.line = b_line_q;
    out_push_entry.record = b_token_q ? '0 : b_rdata_q[b_bank_q];
    out_push_entry.record[RecFlashBit] = b_flash_q;
  end

  cfi_fifo #(
      .Width($bits(out_entry_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (b_valid_q),
      .push_data_i(out_push_entry),
      .pop_i      (out_pop),
      .pop_data_o (out_head),
      .empty_o    (out_empty),
      .full_o     (out_full),
      .count_o    (out_count)
  );

  assign m_valid_o = !out_empty;
  assign out_pop = m_valid_o && m_ready_i;
  assign ctx_retire_beat = out_head.mark.first_gate || out_head.mark.token;
  assign ctx_retire = out_pop && ctx_retire_beat;

  always_comb begin
    m_beat_o.mark = out_head.mark;
    m_beat_o.line = out_head.line;
    // other beats show zero, because a push into an empty queue rewrites the head under a waiting beat
    m_beat_o.ctx = ctx_retire_beat ? ctx_queue_q[ctx_out_q[CtxIdxW-1:0]] : '0;
    m_beat_o.record = out_head.record;
  end

  // framing of the line stream
  `CFI_ASSERT(InFirstOpensLine, in_take && in_beat.mark.first_gate |-> !in_line_q)
  `CFI_ASSERT(InGateInsideLine,
              in_take && !in_beat.mark.first_gate && !in_beat.mark.token |-> in_line_q)
  `CFI_ASSERT(InTokenBetweenLines, in_take && in_beat.mark.token |-> !in_line_q)
  `CFI_ASSERT(InTokenAlone,
              in_take && in_beat.mark.token |-> !in_beat.mark.first_gate && !in_beat.mark.last_gate)
  `CFI_ASSERT(
      InLineLength,
      in_take && in_beat.mark.last_gate && !in_beat.mark.token |-> 32'(gate) + 1 == 32'(gates))

  // buffers
  `CFI_ASSERT(DescNoOverflow, desc_push |-> desc_count < DescPtrW'(DescDepth))
  `CFI_ASSERT(CtxNoOverflow, desc_push |-> ctx_count < CtxPtrW'(CtxDepth))
  `CFI_ASSERT(CtxNoUnderflow, ctx_retire |-> ctx_count != '0)
  `CFI_ASSERT(BankFillWhenFree, s1_valid_q && s1_last_q && !s1_token_q |-> !bank_full_q[s1_bank_q])
  `CFI_ASSERT(BankWriteWhenFree, s1_valid_q && !s1_token_q |-> !bank_full_q[s1_bank_q])
  `CFI_ASSERT(BankReadWhenFull, issue && !issue_token |-> bank_full_q[issue_bank])
  `CFI_ASSERT(OutNoOverflow, b_valid_q |-> !out_full)

  // output stream
  `CFI_ASSERT_KNOWN(OutValidKnown, m_valid_o)
  `CFI_ASSERT_KNOWN(FlashLineKnown, flash_line_o)
  `CFI_ASSERT(OutRecordKnown, m_valid_o |-> !$isunknown(m_beat_o.mark) && !$isunknown
                              (m_beat_o.record))
  `CFI_ASSERT_HANDSHAKE(OutHold, m_valid_o, m_ready_i, m_beat_o)

endmodule
