`include "cfi_assert.svh"

module cfi_das_output
  import cfi_das_pkg::*;
#(
    parameter int unsigned Depth = OutQueueDepth,
    parameter int unsigned Loop  = CreditLoop
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  cfi_das_sample_t                 sample_i,
    output logic                            m_axis_tvalid_o,
    input  logic                            m_axis_tready_i,
    output logic            [         31:0] m_axis_tdata_o,
    output logic            [TuserOutW-1:0] m_axis_tuser_o,
    output logic                            m_axis_tlast_o,
    output logic                            credit_o,
    output logic                            firing_done_o,
    output logic                            firing_done_page_o,
    output logic                            saturated_o
);

  localparam int unsigned EntryW = $bits(cfi_das_sample_t);
  localparam int unsigned QueueAddrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  function automatic logic [QueueAddrW-1:0] next_addr(logic [QueueAddrW-1:0] addr);
    if (addr == QueueAddrW'(Depth - 1)) begin
      return '0;
    end
    return addr + 1'b1;
  endfunction

  // queue memory
  logic [QueueAddrW-1:0] write_addr_q;
  logic [QueueAddrW-1:0] read_addr_q;
  logic [CountW-1:0] stored_q;
  logic read_pending_q;
  logic read;
  logic [EntryW-1:0] read_data;

  logic prefetch_empty;
  logic prefetch_full;
  logic [PrefetchCountW-1:0] prefetch_count;
  logic prefetch_pop;
  cfi_das_sample_t prefetch_head;

  // a read is issued only while the prefetch buffer has room for it and for the read in flight
  assign read = (stored_q != '0) && (32'(prefetch_count) + 32'(read_pending_q) < PrefetchDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (valid_i) begin
        write_addr_q <= next_addr(write_addr_q);
      end
      if (read) begin
        read_addr_q <= next_addr(read_addr_q);
      end
      stored_q <= stored_q + CountW'(valid_i) - CountW'(read);
      read_pending_q <= read;
    end
  end

  cfi_sram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read),
      .read_addr_i (read_addr_q),
      .read_data_o (read_data),
      .write_i     (valid_i),
      .write_addr_i(write_addr_q),
      .write_data_i(sample_i),
      .write_mask_i('1)
  );

  // prefetch ahead of the port register
  cfi_fifo #(
      .Width(EntryW),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (read_pending_q),
      .push_data_i(read_data),
      .pop_i      (prefetch_pop),
      .pop_data_o (prefetch_head),
      .empty_o    (prefetch_empty),
      .full_o     (prefetch_full),
      .count_o    (prefetch_count)
  );

  // port register
  logic valid_q;
  cfi_das_iq_t data_q;
  logic [TuserOutW-1:0] user_q;
  logic last_q;
  logic page_q;
  logic saturated_q;
  logic credit_q;
  logic taken;

  assign prefetch_pop = !prefetch_empty && (!valid_q || m_axis_tready_i);
  assign taken = valid_q && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q <= '0;
      user_q <= '0;
      last_q <= 1'b0;
      page_q <= 1'b0;
      saturated_q <= 1'b0;
    end else if (prefetch_pop) begin
      valid_q <= 1'b1;
      data_q <= prefetch_head.iq;
      user_q[TuserFiringBit] <= prefetch_head.first;
      user_q[TuserGroupBit] <= prefetch_head.first && prefetch_head.group;
      last_q <= prefetch_head.last;
      page_q <= prefetch_head.page;
      saturated_q <= prefetch_head.saturated;
    end else if (m_axis_tready_i) begin
      valid_q <= 1'b0;
    end
  end

  // one credit back for every sample taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= taken;
    end
  end

  assign m_axis_tvalid_o = valid_q;
  assign m_axis_tdata_o = data_q;
  assign m_axis_tuser_o = user_q;
  assign m_axis_tlast_o = last_q;
  assign credit_o = credit_q;

  // events on the edge that takes the sample, so the page is held up to and including it
  assign firing_done_o = taken && last_q;
  assign firing_done_page_o = page_q;
  assign saturated_o = taken && saturated_q;

  // occupancy, every sample that holds a credit between the queue input and the port
  logic [CountW:0] occupancy;
  logic in_open_q;
  logic out_open_q;

  assign occupancy = (CountW + 1)'(stored_q) + (CountW + 1)'(read_pending_q)
                   + (CountW + 1)'(prefetch_count) + (CountW + 1)'(valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= 1'b0;
      out_open_q <= 1'b0;
    end else begin
      if (valid_i) begin
        in_open_q <= !sample_i.last;
      end
      if (taken) begin
        out_open_q <= !last_q;
      end
    end
  end

  logic unused_prefetch;
  assign unused_prefetch = prefetch_full;

  `CFI_ASSERT(QueueCoversCreditLoop, Depth >= Loop)
  `CFI_ASSERT_KNOWN(QueueValidKnown, valid_i)
  `CFI_ASSERT(QueueSampleKnown, valid_i |-> !$isunknown(sample_i))
  `CFI_ASSERT(QueueNoOverflow, valid_i |-> occupancy < (CountW + 1)'(Depth))
  `CFI_ASSERT(QueueStoredInRange, 32'(stored_q) <= Depth)
  `CFI_ASSERT(QueuePrefetchRoom, read_pending_q |-> !prefetch_full || prefetch_pop)
  `CFI_ASSERT(QueueFirstOpens, valid_i && sample_i.first |-> !in_open_q)
  `CFI_ASSERT(QueueInsideFiring, valid_i && !sample_i.first |-> in_open_q)

  // stream rules
  `CFI_ASSERT_KNOWN(OutputValidKnown, m_axis_tvalid_o)
  `CFI_ASSERT_HANDSHAKE(OutputAxis, m_axis_tvalid_o, m_axis_tready_i, {
                        m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o})
  `CFI_ASSERT(OutputAxisKnown, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tuser_o,
                                                                m_axis_tlast_o}))
  `CFI_ASSERT(OutputFirstOpens, taken && m_axis_tuser_o[TuserFiringBit] |-> !out_open_q)
  `CFI_ASSERT(OutputInsideFiring, taken && !m_axis_tuser_o[TuserFiringBit] |-> out_open_q)
  `CFI_ASSERT(OutputGroupOnFirst,
              m_axis_tvalid_o && m_axis_tuser_o[TuserGroupBit] |-> m_axis_tuser_o[TuserFiringBit])
  `CFI_ASSERT(OutputCreditAfterTaken, credit_o |-> $past(taken))

`ifdef FORMAL
  // the queue and port rules in the one-expression form that the proof flow reads
  logic hold_q;
  logic [$bits(cfi_das_iq_t)+TuserOutW:0] held_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= valid_q && !m_axis_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_payload_q <= {data_q, user_q, last_q};
  end

  FormalNoOverflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!valid_i || (occupancy < (CountW + 1)'(Depth))));
  FormalStoredInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(stored_q) <= Depth));
  FormalPrefetchRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!read_pending_q || !prefetch_full || prefetch_pop));
  FormalFirstOpens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(valid_i && sample_i.first) || !in_open_q));
  FormalInsideFiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(valid_i && !sample_i.first) || in_open_q));
  FormalPortFirstOpens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(taken && m_axis_tuser_o[TuserFiringBit]) || !out_open_q));
  FormalPortInsideFiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(taken && !m_axis_tuser_o[TuserFiringBit]) || out_open_q));
  FormalPortHold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!hold_q || (valid_q && ({data_q, user_q, last_q} == held_payload_q))));
`endif

  `CFI_COVER(OutputBackpressure, m_axis_tvalid_o && !m_axis_tready_i)
  `CFI_COVER(OutputPrefetchFull, prefetch_full)
  `CFI_COVER(OutputSaturated, saturated_o)
  `CFI_COVER(OutputQueueDeep, 32'(occupancy) >= Loop)

endmodule
